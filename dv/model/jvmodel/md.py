"""Mode decision (jv_md)."""

import numpy as np

from . import cost, intra, motion, mvpred, quant, transform
from .ipre import CTU_SIZE, deinterleave, inside, pu_index, unpack_candidate, write_hex
from .tables import (LAMBDA_SATD, LAMBDA_SSE, MD_BUDGET_MAX, MD_BUDGET_MIN, MD_CLOSE_CYCLES, MD_LEAD_CYCLES,
                     MD_PASS_CYCLES, effective_budget, pass1_charge, pass3_charge)

# Candidate indices
MERGE_INDICES = (0, 1, 2)
AMVP_INDEX = 3
INTRA_INDICES = (4, 5, 6)
NXN_INDEX = 7

# Option variants, in tie order
SKIP = 0
LARGEST = 1
SPLIT = 2
VARIANT_NAMES = {SKIP: "skip", LARGEST: "largest", SPLIT: "split"}

# Prediction codes of the decision word
PRED_SKIP = 0
PRED_MERGE = 1
PRED_AMVP = 2
PRED_INTRA = 3
PRED_INTRA_NXN = 4

DEC_W = 64
DEC_FIELDS = {
    "size": (0, 2), "pred": (2, 3), "tu_split": (5, 1), "merge_idx": (6, 2),
    "mv_x": (8, 16), "mv_y": (24, 16),
    "mode0": (40, 6), "mode1": (46, 6), "mode2": (52, 6), "mode3": (58, 6),
}
PASS_COUNT_W = 10

# Neighbor kinds
KIND_NONE = 0
KIND_INTRA = 1
KIND_INTER = 2


class NeighborMap:
    """Final decisions of mode decision on the 4x4 grid of one picture.

    Mode decision reads it for neighbor locations in earlier CTUs and writes every CTU's decisions into it
    once the CTU is closed. Pass the same map to every CTU of a picture in raster order.
    """

    def __init__(self, width, height):
        self.width = width
        self.height = height
        columns = (width + 3) // 4
        rows = (height + 3) // 4
        self.kind = np.zeros((rows, columns), dtype=np.int64)
        self.mode = np.zeros((rows, columns), dtype=np.int64)
        self.mv = np.zeros((rows, columns, 2), dtype=np.int64)

    def intra_mode(self, x, y):
        """IntraPredModeY at a luma position, None for an inter block."""
        kind = self.kind[y >> 2, x >> 2]
        if kind == KIND_NONE:
            raise ValueError(f"no decision recorded at ({x}, {y})")
        return int(self.mode[y >> 2, x >> 2]) if kind == KIND_INTRA else None

    def motion(self, x, y):
        """Neighbor content for mvpred: INTRA or the vector of an inter PU."""
        kind = self.kind[y >> 2, x >> 2]
        if kind == KIND_NONE:
            raise ValueError(f"no decision recorded at ({x}, {y})")
        if kind == KIND_INTRA:
            return mvpred.INTRA
        return (int(self.mv[y >> 2, x >> 2, 0]), int(self.mv[y >> 2, x >> 2, 1]))

    def record(self, cu):
        x, y, size = cu["x"], cu["y"], cu["size"]
        rows = slice(y >> 2, (y + size) >> 2)
        columns = slice(x >> 2, (x + size) >> 2)
        if cu["pred"] in (PRED_INTRA, PRED_INTRA_NXN):
            self.kind[rows, columns] = KIND_INTRA
            self.mv[rows, columns] = 0
            if cu["pred"] == PRED_INTRA:
                self.mode[rows, columns] = cu["modes"][0]
            else:
                for k in range(4):
                    self.mode[(y >> 2) + (k >> 1), (x >> 2) + (k & 1)] = cu["modes"][k]
        else:
            self.kind[rows, columns] = KIND_INTER
            self.mode[rows, columns] = 0
            self.mv[rows, columns] = cu["mv"]


class Node:
    """One node of the coding quadtree."""

    def __init__(self, x, y, size, width, height):
        self.x = x
        self.y = y
        self.size = size
        self.inside = inside(x, y, size, width, height)
        self.children = []
        if size > 8 and not self.inside:
            half = size // 2
            for k in range(4):
                cx = x + half * (k & 1)
                cy = y + half * (k >> 1)
                if cx < width and cy < height:
                    self.children.append(Node(cx, cy, half, width, height))
        elif size > 8:
            half = size // 2
            self.children = [Node(x + half * (k & 1), y + half * (k >> 1), half, width, height) for k in range(4)]
        self.candidates = []
        self.options = []
        self.split = False
        self.j_star = 0
        self.best = None

    def post_order(self):
        for child in self.children:
            yield from child.post_order()
        yield self


class Context:
    """Per-CTU inputs shared by the evaluation steps."""

    def __init__(self, src_y, src_cb, src_cr, width, height, ctu_x, ctu_y, bitdepth, qp, cand, is_p, neighbors,
                 inter=None):
        self.src = (np.asarray(src_y, dtype=np.int64), np.asarray(src_cb, dtype=np.int64),
                    np.asarray(src_cr, dtype=np.int64))
        self.width = width
        self.height = height
        self.x0 = CTU_SIZE * ctu_x
        self.y0 = CTU_SIZE * ctu_y
        self.bitdepth = bitdepth
        self.qp = qp
        self.lambda_sse = LAMBDA_SSE[qp]
        self.lambda_satd = LAMBDA_SATD[qp]
        self.cand = cand
        self.is_p = is_p
        self.neighbors = neighbors

        # Keep the motion data of an open or clean CTU
        self.ref = None
        self.fmv = None
        self.clean_x = None
        self.predictions = {}
        if inter is not None and inter["kind"] != "intra":
            self.ref = inter["ref"]
            self.fmv = [motion.fmv_fields(word) for word in inter["fmv_words"]]
            self.clean_x = inter.get("clean_x") if inter["kind"] == "clean" else None
            if inter["kind"] == "clean" and self.clean_x is None:
                raise ValueError("a clean CTU needs clean_x")

    @property
    def has_motion(self):
        return self.fmv is not None

    def prediction(self, x, y, size, mv):
        """Luma, Cb and Cr motion-compensated predictions of a CU, kept for every later use."""
        key = (x, y, size, mv)
        if key not in self.predictions:
            luma = motion.luma_pred(self.ref, x, y, size, size, mv[0], mv[1], self.bitdepth)
            cb, cr = motion.chroma_pred(self.ref, x // 2, y // 2, size // 2, size // 2, mv[0], mv[1],
                                        self.bitdepth)
            self.predictions[key] = (luma, cb, cr)
        return self.predictions[key]

    def fme_result(self, size, x, y):
        """(valid, mvx, mvy, satd) of jv_fme for the PU of a size at a luma position."""
        return self.fmv[pu_index(size, x - self.x0, y - self.y0)]

    def rank1_mode(self, size, x, y):
        return self.cand[pu_index(size, x - self.x0, y - self.y0)]["modes"][0]

    def in_ctu(self, x, y):
        return self.x0 <= x < self.x0 + CTU_SIZE and self.y0 <= y < self.y0 + CTU_SIZE


def pack_decision(fields):
    word = 0
    for name, (low, width) in DEC_FIELDS.items():
        value = int(fields.get(name, 0))
        if name in ("mv_x", "mv_y"):
            if not -(1 << (width - 1)) <= value < (1 << (width - 1)):
                raise ValueError(f"{name} = {value} does not fit {width} bits")
            value &= (1 << width) - 1
        elif not 0 <= value < (1 << width):
            raise ValueError(f"{name} = {value} does not fit {width} bits")
        word |= value << low
    return word


def unpack_decision(word):
    word = int(word)
    fields = {name: (word >> low) & ((1 << width) - 1) for name, (low, width) in DEC_FIELDS.items()}
    for name in ("mv_x", "mv_y"):
        if fields[name] >= 1 << 15:
            fields[name] -= 1 << 16
    return fields


def pack_passes(counts):
    word = 0
    for slot, count in enumerate(counts):
        if not 0 <= count < (1 << PASS_COUNT_W):
            raise ValueError(f"pass count {count} does not fit")
        word |= count << (PASS_COUNT_W * slot)
    return word


def normalize_candidates(cand):
    """Candidate dicts from dicts or packed words."""
    if len(cand) != 85:
        raise ValueError(f"expected 85 candidate entries, got {len(cand)}")
    return [unpack_candidate(entry) if not isinstance(entry, dict) else entry for entry in cand]


# MPM estimation
def neighbor_intra_mode(ctx, node, xn, yn, xp, yp, own_modes):
    """Estimated IntraPredModeY at (xn, yn) for the PU at (xp, yp), None when not available or not intra."""
    if not intra.zscan_available(xp, yp, xn, yn, ctx.width, ctx.height):
        return None
    if not ctx.in_ctu(xn, yn):
        return ctx.neighbors.intra_mode(xn, yn)
    if own_modes is not None and node.x <= xn < node.x + 8 and node.y <= yn < node.y + 8:
        k = ((yn - node.y) >> 2) * 2 + ((xn - node.x) >> 2)
        return own_modes[k]
    size = node.size
    qx = node_origin(xn, ctx.x0, size)
    qy = node_origin(yn, ctx.y0, size)
    return ctx.rank1_mode(size, qx, qy)


def node_origin(value, origin, size):
    return origin + ((value - origin) // size) * size


def estimated_mpm(ctx, node, xp, yp, own_modes=None):
    left = neighbor_intra_mode(ctx, node, xp - 1, yp, xp, yp, own_modes)

    # Take DC above the CTB row, as clause 8.4.2 requires
    if yp - 1 < ((yp >> 6) << 6):
        above = None
    else:
        above = neighbor_intra_mode(ctx, node, xp, yp - 1, xp, yp, own_modes)
    return intra.mpm_list(left, above)


# Candidate list
def intra_candidates(ctx, node):
    entry = ctx.cand[pu_index(node.size, node.x - ctx.x0, node.y - ctx.y0)]
    if not entry["valid"]:
        raise ValueError(f"no intra candidate for the {node.size}x{node.size} CU at ({node.x}, {node.y})")
    mpm = estimated_mpm(ctx, node, node.x, node.y)
    out = []
    for rank, index in enumerate(INTRA_INDICES):
        mode = entry["modes"][rank]
        r_hdr = cost.r_hdr_intra(node.size, cost.r_mode(mode, mpm), ctx.is_p)
        out.append({"index": index, "kind": "intra", "modes": [mode], "satd": entry["costs"][rank],
                    "r_hdr": r_hdr, "mpm": [mpm]})

    # Add the NxN candidate of an 8x8 CU
    if node.size == 8:
        modes = list(entry["nxn_modes"])
        mode_bits = []
        lists = []
        for k in range(4):
            xp = node.x + 4 * (k & 1)
            yp = node.y + 4 * (k >> 1)
            mpm_k = estimated_mpm(ctx, node, xp, yp, modes)
            lists.append(mpm_k)
            mode_bits.append(cost.r_mode(modes[k], mpm_k))
        out.append({"index": NXN_INDEX, "kind": "nxn", "modes": modes, "satd": entry["nxn_satd"],
                    "r_hdr": cost.r_hdr_intra_nxn(mode_bits, ctx.is_p), "mpm": lists})
    return out


# Motion estimation of the neighbors
def motion_picture(ctx, node):
    """mvpred view of the estimated neighbors of a CU."""
    size = node.size

    def lookup(x, y):
        if not ctx.in_ctu(x, y):
            return ctx.neighbors.motion(x, y)
        valid, mvx, mvy, _ = ctx.fme_result(size, node_origin(x, ctx.x0, size), node_origin(y, ctx.y0, size))
        return (mvx, mvy) if valid else None

    return mvpred.Picture(ctx.width, ctx.height, lookup)


def vector_allowed(ctx, node, mv):
    return bool(motion.allowed(node.x, node.size, mv[0], mv[1], ctx.clean_x))


def inter_candidates(ctx, node):
    picture = motion_picture(ctx, node)
    src = ctx.src[0][node.y:node.y + node.size, node.x:node.x + node.size]
    out = []

    # Add the merge candidates with distinct allowed vectors
    merge = mvpred.merge_vectors(picture, node.x, node.y, node.size, node.size)
    for index, mv in zip(MERGE_INDICES, merge):
        if not vector_allowed(ctx, node, mv) or any(candidate["mv"] == mv for candidate in out):
            continue
        luma = ctx.prediction(node.x, node.y, node.size, mv)[0]
        out.append({"index": index, "kind": "merge", "mv": mv, "merge_idx": index,
                    "satd": int(cost.satd(src - luma)), "r_hdr": cost.r_hdr_merge(index)})

    # Add AMVP with the FME vector and the cheaper predictor
    valid, mvx, mvy, satd = ctx.fme_result(node.size, node.x, node.y)
    if valid:
        mv = (mvx, mvy)
        if not vector_allowed(ctx, node, mv):
            raise ValueError(f"FME vector {mv} of the {node.size}x{node.size} PU at ({node.x}, {node.y}) "
                             "is not allowed")
        predictors = mvpred.amvp_vectors(picture, node.x, node.y, node.size, node.size)
        bits = [cost.r_mv(mv[0] - mvp[0], mv[1] - mvp[1]) for mvp in predictors]
        mvp_idx = 0 if bits[0] <= bits[1] else 1
        mvp = predictors[mvp_idx]
        mvd = (mv[0] - mvp[0], mv[1] - mvp[1])
        out.append({"index": AMVP_INDEX, "kind": "amvp", "mv": mv, "merge_idx": 0, "satd": satd,
                    "r_hdr": cost.r_hdr_amvp(mvd), "mvp_idx": mvp_idx, "mvp": mvp, "mvd": mvd})
    return out


def skip_options(ctx, node):
    """Exact skip cost of every merge candidate."""
    options = []
    for candidate in node.candidates:
        if candidate["kind"] != "merge":
            continue
        luma, cb, cr = ctx.prediction(node.x, node.y, node.size, candidate["mv"])
        cx, cy, half = node.x // 2, node.y // 2, node.size // 2
        distortion = (cost.sse(ctx.src[0][node.y:node.y + node.size, node.x:node.x + node.size], luma)
                      + cost.sse(ctx.src[1][cy:cy + half, cx:cx + half], cb)
                      + cost.sse(ctx.src[2][cy:cy + half, cx:cx + half], cr))
        rate = cost.r_hdr_skip(candidate["index"])
        options.append({"index": candidate["index"], "variant": SKIP, "candidate": candidate,
                        "j": cost.sat40(distortion + cost.rnd(ctx.lambda_sse, rate)), "rate": rate,
                        "d_y": 0, "r_y": 0, "d_c": 0, "r_c": 0, "r_hdr": rate, "r_tt": 0})
    return options


def build_candidates(ctx, node):
    candidates = []
    if ctx.has_motion:
        candidates += inter_candidates(ctx, node)
    candidates += intra_candidates(ctx, node)
    for candidate in candidates:
        candidate["j_satd"] = int(candidate["satd"]) + cost.rnd(ctx.lambda_satd, candidate["r_hdr"])
    candidates.sort(key=lambda candidate: (candidate["j_satd"], candidate["index"]))
    return candidates


# TU configurations
def luma_tus(node, candidate, variant):
    """(x, y, size, mode) of every luma TU in decoding order."""
    if candidate["kind"] == "nxn":
        return [(node.x + 4 * (k & 1), node.y + 4 * (k >> 1), 4, candidate["modes"][k]) for k in range(4)]
    largest = min(node.size, 32)
    size = largest if variant == LARGEST else largest // 2
    return tiles(node.x, node.y, node.size, size, candidate["modes"][0])


def chroma_tus(node, candidate):
    """(x, y, size, mode) of every chroma TU of one component, in chroma samples."""
    size = max(min(node.size, 32) // 2, 4)
    return tiles(node.x // 2, node.y // 2, node.size // 2, size, candidate["modes"][0])


def inter_luma_tus(node, variant):
    largest = min(node.size, 32)
    size = largest if variant == LARGEST else largest // 2
    return tiles(node.x, node.y, node.size, size, None)


def inter_chroma_tus(node):
    size = max(min(node.size, 32) // 2, 4)
    return tiles(node.x // 2, node.y // 2, node.size // 2, size, None)


def tiles(x, y, area, size, mode):
    count = area // size
    return [(x + size * column, y + size * row, size, mode)
            for column, row in (deinterleave(k) for k in range(count * count))]


# Evaluations
def source_prediction(ctx, cidx, x, y, size, mode):
    """Intra prediction of a TU from source neighbors, position in the plane's own samples."""
    plane = ctx.src[cidx]
    scale = 0 if cidx == 0 else 1
    left, top, corner = intra.reference_samples(
        lambda xn, yn: plane[yn, xn],
        lambda xn, yn: intra.zscan_available(x << scale, y << scale, xn << scale, yn << scale,
                                             ctx.width, ctx.height),
        x, y, size, ctx.bitdepth)
    return intra.predict_block(left, top, corner, size, mode, cidx, ctx.bitdepth)


def code_tu(ctx, cidx, x, y, size, mode):
    plane = ctx.src[cidx]
    prediction = source_prediction(ctx, cidx, x, y, size, mode)
    residual = plane[y:y + size, x:x + size] - prediction
    dst = cidx == 0 and size == 4
    coeff = transform.forward(residual, ctx.bitdepth, dst)
    return quant.quantize_tu(coeff, ctx.qp, cidx != 0, ctx.bitdepth, True)


def code_inter_tu(ctx, cidx, node, prediction, x, y, size):
    """Code one TU of an inter candidate from the CU's prediction, position in the plane's own samples."""
    scale = 0 if cidx == 0 else 1
    left = x - (node.x >> scale)
    top = y - (node.y >> scale)
    residual = ctx.src[cidx][y:y + size, x:x + size] - prediction[cidx][top:top + size, left:left + size]
    coeff = transform.forward(residual, ctx.bitdepth, False)
    return quant.quantize_tu(coeff, ctx.qp, cidx != 0, ctx.bitdepth, False)


def evaluate(ctx, node, candidate, variant, chroma=None):
    """Code one candidate with one TU configuration, returning its J and rate terms."""
    inter = candidate["kind"] in ("merge", "amvp")
    prediction = ctx.prediction(node.x, node.y, node.size, candidate["mv"]) if inter else None

    # Code the luma TUs
    d_y = 0
    r_y = 0
    luma = inter_luma_tus(node, variant) if inter else luma_tus(node, candidate, variant)
    for x, y, size, mode in luma:
        if inter:
            result = code_inter_tu(ctx, 0, node, prediction, x, y, size)
        else:
            result = code_tu(ctx, 0, x, y, size, mode)
        d_y = cost.sat40(d_y + result["dist"])
        r_y += result["rate"]

    # Code both chroma components, or reuse pass 1
    if chroma is None:
        d_c = 0
        r_c = 0
        for cidx in (1, 2):
            for x, y, size, mode in (inter_chroma_tus(node) if inter else chroma_tus(node, candidate)):
                if inter:
                    result = code_inter_tu(ctx, cidx, node, prediction, x, y, size)
                else:
                    result = code_tu(ctx, cidx, x, y, size, mode)
                d_c = cost.sat40(d_c + result["dist"])
                r_c += result["rate"]
    else:
        d_c, r_c = chroma

    tree = "nxn" if candidate["kind"] == "nxn" else VARIANT_NAMES[variant]
    r_tt = cost.r_tt(node.size, tree)
    rate = candidate["r_hdr"] + r_tt + r_y + r_c
    j = cost.sat40(d_y + d_c + cost.rnd(ctx.lambda_sse, rate))
    return {"index": candidate["index"], "variant": variant, "candidate": candidate, "j": j, "rate": rate,
            "d_y": d_y, "r_y": r_y, "d_c": d_c, "r_c": r_c, "r_hdr": candidate["r_hdr"], "r_tt": r_tt}


# Closing decision
def close(ctx, node):
    if not node.inside:
        node.split = True
        node.j_star = cost.sat40_sum(child.j_star for child in node.children)
        return
    node.best = min(node.options, key=lambda option: (option["j"], option["index"], option["variant"]))
    if node.size == 8:
        node.split = False
        node.j_star = cost.sat40(node.best["j"])
        return
    flag = cost.rnd(ctx.lambda_sse, 1)
    j_leaf = cost.sat40(node.best["j"] + flag)
    j_split = cost.sat40(cost.sat40_sum(child.j_star for child in node.children) + flag)
    node.split = j_split < j_leaf
    node.j_star = min(j_leaf, j_split)


def leaves(node):
    if node.split:
        for child in node.children:
            yield from leaves(child)
    else:
        yield node


def coded_split_flags(node):
    count = 1 if node.inside and node.size > 8 else 0
    if node.split:
        count += sum(coded_split_flags(child) for child in node.children)
    return count


def leaf_record(node):
    option = node.best
    candidate = option["candidate"]
    modes = [0, 0, 0, 0]
    mv = (0, 0)
    merge_idx = 0
    if candidate["kind"] == "nxn":
        pred = PRED_INTRA_NXN
        modes = list(candidate["modes"])
    elif candidate["kind"] == "intra":
        pred = PRED_INTRA
        modes = [candidate["modes"][0], 0, 0, 0]
    elif candidate["kind"] == "amvp":
        pred = PRED_AMVP
        mv = candidate["mv"]
    else:
        pred = PRED_SKIP if option["variant"] == SKIP else PRED_MERGE
        mv = candidate["mv"]
        merge_idx = candidate["merge_idx"]
    record = {
        "x": node.x, "y": node.y, "size": node.size, "pred": pred, "modes": modes,
        "tu_split": 1 if option["variant"] == SPLIT else 0, "merge_idx": merge_idx, "mv": mv,
        "index": option["index"], "variant": option["variant"], "j": option["j"], "rate": option["rate"],
    }
    if candidate["kind"] == "amvp":
        record.update(mvp_idx=candidate["mvp_idx"], mvp=candidate["mvp"], mvd=candidate["mvd"])
    return record


def decision_word(record):
    return pack_decision({
        "size": record["size"].bit_length() - 4,
        "pred": record["pred"],
        "tu_split": record["tu_split"],
        "merge_idx": record["merge_idx"],
        "mv_x": record["mv"][0],
        "mv_y": record["mv"][1],
        "mode0": record["modes"][0], "mode1": record["modes"][1],
        "mode2": record["modes"][2], "mode3": record["modes"][3],
    })


def md_ctu(src_y, src_cb, src_cr, width, height, ctu_x, ctu_y, bitdepth, qp, budget, cand, is_p=False,
           neighbors=None, inter=None):
    """Mode decision of one CTU.

    src_y is the source luma picture [y][x] (height x width), src_cb and src_cr the source chroma planes
    (height / 2 x width / 2). ctu_x and ctu_y are the CTU column and row. qp is the CTU's QP_n, budget the
    MD_BUDGET value (1872 to 2900). cand holds the 85 intra-candidate entries of the CTU, as the dicts of
    ipre_ctu or as packed words. is_p selects the header bits of a P picture. neighbors is the NeighborMap
    of the picture, which must hold the decisions of every earlier CTU that a neighbor location reaches; a
    new one is made when it is None, which suits the picture's first CTU. The CTU's decisions are recorded
    into it.

    inter is None for a CTU of an I picture, or the motion data of a CTU of a P picture from inter_ctu: a
    dict with kind ("open", "clean" or "intra"), ref (the motion.Reference), fmv_words (the 85 words of
    jv_fme) and clean_x (Xc of a clean CTU). A P picture always takes the P-picture header bits, and an
    intra-only CTU of the refresh column has intra candidates only.

    Returns a dict with words (64 decision words of the 8x8 blocks in z-order, 0 outside the picture), cus
    (leaf CU records in z-order), r_ctu, passes (evaluations completed in passes 1, 2 and 3), md_passes (the
    MD_PASSES layout), inter_evaluations (inter candidates evaluated in passes 1 and 3, one prediction fetch
    each), t_end (final time counter), b_eff, n8 and j_ctu (J* of the CTU).
    """
    if not MD_BUDGET_MIN <= budget <= MD_BUDGET_MAX:
        raise ValueError(f"budget {budget} outside {MD_BUDGET_MIN}..{MD_BUDGET_MAX}")
    if neighbors is None:
        neighbors = NeighborMap(width, height)
    cand = normalize_candidates(cand)
    if inter is not None:
        is_p = True
    ctx = Context(src_y, src_cb, src_cr, width, height, ctu_x, ctu_y, bitdepth, qp, cand, is_p, neighbors,
                  inter)

    # Build the quadtree and the candidate lists
    root = Node(ctx.x0, ctx.y0, CTU_SIZE, width, height)
    cus = [node for node in root.post_order() if node.inside]
    for node in cus:
        node.candidates = build_candidates(ctx, node)
        node.options += skip_options(ctx, node)

    w = min(CTU_SIZE, width - ctx.x0)
    h = min(CTU_SIZE, height - ctx.y0)
    n8 = (w // 8) * (h // 8)
    charges = sum(pass1_charge(node.size, ctx.has_motion) for node in cus)
    b_eff = effective_budget(budget, n8, charges if ctx.has_motion else 0)
    t = MD_LEAD_CYCLES
    passes = [0, 0, 0]
    inter_evaluations = 0
    pass1 = {}

    # Pass 1: rank 1 with the largest TUs
    for node in cus:
        option = evaluate(ctx, node, node.candidates[0], LARGEST)
        node.options.append(option)
        pass1[id(node)] = option
        t += pass1_charge(node.size, ctx.has_motion)
        passes[0] += 1
        inter_evaluations += node.candidates[0]["kind"] in ("merge", "amvp")

    # Pass 2: rank 1 with TUs split once
    stopped = False
    for node in cus:
        rank1 = node.candidates[0]
        if rank1["kind"] == "nxn":
            continue
        cycles = MD_PASS_CYCLES[2][node.size]
        if t + cycles + MD_CLOSE_CYCLES > b_eff:
            stopped = True
            break
        first = pass1[id(node)]
        node.options.append(evaluate(ctx, node, rank1, SPLIT, chroma=(first["d_c"], first["r_c"])))
        t += cycles
        passes[1] += 1

    # Pass 3: rank 2 with the largest TUs, smallest CUs first
    if not stopped:
        order = [node for size in (8, 16, 32, 64) for node in z_order(root) if node.inside and node.size == size]
        for node in order:
            rank2 = node.candidates[1]
            cycles = pass3_charge(node.size, rank2["kind"] in ("merge", "amvp"))
            if t + cycles + MD_CLOSE_CYCLES > b_eff:
                break
            node.options.append(evaluate(ctx, node, rank2, LARGEST))
            t += cycles
            passes[2] += 1
            inter_evaluations += rank2["kind"] in ("merge", "amvp")

    # Close the quadtree bottom-up
    for node in root.post_order():
        close(ctx, node)

    # Collect the leaves and their words
    records = [leaf_record(node) for node in leaves(root)]
    words = [0] * 64
    for record in records:
        word = decision_word(record)
        for block in range(64):
            bx, by = deinterleave(block)
            x = ctx.x0 + 8 * bx
            y = ctx.y0 + 8 * by
            if record["x"] <= x < record["x"] + record["size"] and record["y"] <= y < record["y"] + record["size"]:
                words[block] = word
        neighbors.record(record)

    r_ctu = coded_split_flags(root) + sum(record["rate"] for record in records)
    return {
        "words": words,
        "cus": records,
        "r_ctu": r_ctu,
        "passes": tuple(passes),
        "inter_evaluations": inter_evaluations,
        "md_passes": pack_passes(passes),
        "t_end": t,
        "b_eff": b_eff,
        "n8": n8,
        "j_ctu": root.j_star,
        "nodes": cus,
    }


def inter_ctu(ref, entry, refresh=None):
    """Motion data of md_ctu from the reference and one CTU entry of motion.picture_motion."""
    kind = entry["kind"]
    clean_x = CTU_SIZE * refresh[0] if kind == "clean" else None
    return {"kind": kind, "ref": ref, "fmv_words": entry["fmv_words"], "clean_x": clean_x}


def z_order(node):
    """Pre-order walk, which visits the CUs of one size in z-order."""
    yield node
    for child in node.children:
        yield from z_order(child)
