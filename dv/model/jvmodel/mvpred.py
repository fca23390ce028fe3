"""Motion vector prediction."""

from collections import namedtuple

from . import intra

MAX_NUM_MERGE_CAND = 3
LOG2_PAR_MRG_LEVEL = 2
AMVP_LIST_SIZE = 2

# Neighbor content returned by a lookup, besides an inter vector (mvx, mvy)
INTRA = "intra"

Candidate = namedtuple("Candidate", ["source", "mv"])


class Picture:
    """Picture size and neighbor lookup shared by the merge and AMVP derivations.

    lookup(x, y) gives the prediction unit that covers a luma position: None when its data are not available,
    INTRA for an intra CU, or the (mvx, mvy) of an inter PU with refIdxL0 0. It is only asked about positions
    that z-scan availability allows.
    """

    def __init__(self, width, height, lookup):
        self.width = width
        self.height = height
        self.lookup = lookup

    def neighbor(self, xp, yp, xn, yn):
        """Prediction block availability of clause 6.4.2 for a PART_2Nx2N PU, with the neighbor's vector."""
        # Take position availability first, because the lookup need not answer for later positions
        if not intra.zscan_available(xp, yp, xn, yn, self.width, self.height):
            return None
        content = self.lookup(xn, yn)
        if content is None or content == INTRA:
            return None
        return (int(content[0]), int(content[1]))


def parallel_merge_blocked(xp, yp, xn, yn):
    return (xp >> LOG2_PAR_MRG_LEVEL) == (xn >> LOG2_PAR_MRG_LEVEL) and \
        (yp >> LOG2_PAR_MRG_LEVEL) == (yn >> LOG2_PAR_MRG_LEVEL)


def spatial_merge(picture, xp, yp, w, h):
    """Spatial merging candidates of clause 8.5.3.2.3 in list order, as Candidate tuples."""
    positions = {
        "A1": (xp - 1, yp + h - 1),
        "B1": (xp + w - 1, yp - 1),
        "B0": (xp + w, yp - 1),
        "A0": (xp - 1, yp + h),
        "B2": (xp - 1, yp - 1),
    }

    # Find each location's availability and vector
    motion = {}
    for name, (xn, yn) in positions.items():
        if parallel_merge_blocked(xp, yp, xn, yn):
            motion[name] = None
        else:
            motion[name] = picture.neighbor(xp, yp, xn, yn)

    # Prune only the pairs that the clause compares
    def same(first, second):
        return motion[first] is not None and motion[first] == motion[second]

    flags = {}
    flags["A1"] = motion["A1"] is not None
    flags["B1"] = motion["B1"] is not None and not same("A1", "B1")
    flags["B0"] = motion["B0"] is not None and not same("B1", "B0")
    flags["A0"] = motion["A0"] is not None and not same("A1", "A0")
    flags["B2"] = (motion["B2"] is not None and not same("A1", "B2") and not same("B1", "B2")
                   and flags["A0"] + flags["A1"] + flags["B0"] + flags["B1"] != 4)
    return [Candidate(name, motion[name]) for name in ("A1", "B1", "B0", "A0", "B2") if flags[name]]


def merge_list(picture, xp, yp, w, h, max_candidates=MAX_NUM_MERGE_CAND):
    """mergeCandList of clause 8.5.3.2.2 for a P slice without temporal candidate, cut to MaxNumMergeCand.

    The PU is PART_2Nx2N, so the CU has the PU's position and size.
    """
    candidates = spatial_merge(picture, xp, yp, w, h)[:max_candidates]

    # Pad with zero candidates of clause 8.5.3.2.5, all with refIdxL0 0 for one reference
    while len(candidates) < max_candidates:
        candidates.append(Candidate("zero", (0, 0)))
    return candidates


def amvp_spatial(picture, xp, yp, w, h):
    """availableFlagL0A, mvL0A, availableFlagL0B and mvL0B of clause 8.5.3.2.7 for refIdxL0 0."""
    a_positions = [(xp - 1, yp + h), (xp - 1, yp + h - 1)]
    b_positions = [(xp + w, yp - 1), (xp + w - 1, yp - 1), (xp - 1, yp - 1)]

    # Take the first inter neighbor of A0 and A1
    a_motion = [picture.neighbor(xp, yp, xn, yn) for xn, yn in a_positions]
    is_scaled = any(mv is not None for mv in a_motion)
    mv_a = next((mv for mv in a_motion if mv is not None), None)

    # Take the first inter neighbor of B0, B1 and B2
    b_motion = [picture.neighbor(xp, yp, xn, yn) for xn, yn in b_positions]
    mv_b = next((mv for mv in b_motion if mv is not None), None)

    # Move B to A when neither A location holds an inter PU
    if not is_scaled:
        if mv_b is not None:
            mv_a = mv_b

        # Search B again for a vector to scale, which with one reference is the same vector unscaled
        mv_b = next((mv for mv in b_motion if mv is not None), None)
    return mv_a, mv_b


def amvp_list(picture, xp, yp, w, h):
    """mvpListL0 of clause 8.5.3.2.6 without temporal candidate, as two Candidate tuples."""
    mv_a, mv_b = amvp_spatial(picture, xp, yp, w, h)
    candidates = []
    if mv_a is not None:
        candidates.append(Candidate("A", mv_a))
    if mv_b is not None and mv_b != mv_a:
        candidates.append(Candidate("B", mv_b))
    while len(candidates) < AMVP_LIST_SIZE:
        candidates.append(Candidate("zero", (0, 0)))
    return candidates[:AMVP_LIST_SIZE]


def merge_vectors(picture, xp, yp, w, h):
    return [candidate.mv for candidate in merge_list(picture, xp, yp, w, h)]


def amvp_vectors(picture, xp, yp, w, h):
    return [candidate.mv for candidate in amvp_list(picture, xp, yp, w, h)]
