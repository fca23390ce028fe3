"""Picture-level model of the pipeline."""

import argparse
import sys
import time
from pathlib import Path

import numpy as np

from . import clips, ipre, md, motion, quant, rec
from .tables import MD_BUDGET_MAX, MD_BUDGET_MIN, MD_CLOSE_CYCLES

CTU_SIZE = 64
RC_OFFSET_LIMIT = 12
STAGES = ("load", "search", "refine", "decide", "recon")
COARSE_CYCLES = 1625
COARSE_START = 69
REFINE_POSITIONS = 578
FME_GROUP_CYCLES = 22


class SinkBits:
    """Bit counts that the testbench's entropy-engine sink returns: per_record bits a record plus per_ctu."""

    def __init__(self, per_record=32, per_ctu=0):
        self.per_record = per_record
        self.per_ctu = per_ctu

    def __call__(self, packet):
        return self.per_record * len(packet) + self.per_ctu


class RateControl:
    """QP_n of every CTU by the rate-control rule of the encoding specification."""

    def __init__(self, slice_qp, picture_bits, bitdepth, qmin=-12, qmax=51, step=2, bits=None):
        low, high = quant.qp_range(bitdepth)
        self.slice_qp = slice_qp
        self.picture_bits = picture_bits
        self.qmin = max(qmin, low)
        self.qmax = min(qmax, high)
        self.step = step
        self.bits = bits if bits is not None else SinkBits()
        self.shift = max(0, picture_bits.bit_length() - 5)
        self.counts = []
        self.rates = []
        self.blocks = []
        self.previous = slice_qp
        self.per_block = None

    def start(self, blocks_per_ctu):
        total = sum(blocks_per_ctu)
        self.per_block = (self.picture_bits * 256) // total
        self.cumulative = list(np.cumsum(blocks_per_ctu))

    def target(self, k):
        if k < 0:
            return 0
        return (self.per_block * int(self.cumulative[k])) >> 8

    def next_qp(self, n):
        spent = sum(self.counts[:max(0, n - 7)]) + sum(self.rates[max(0, n - 7):max(0, n - 2)])
        error = spent - self.target(n - 3)
        if error >= 0:
            offset = min(RC_OFFSET_LIMIT, error >> self.shift)
        else:
            offset = -min(RC_OFFSET_LIMIT, (-error) >> self.shift)
        move = min(max(self.slice_qp + offset - self.previous, -self.step), self.step)
        # Clip3 as H.265 defines it, which gives qmin when the limits cross
        qp = self.previous + move
        qp = self.qmin if qp < self.qmin else self.qmax if qp > self.qmax else qp
        self.previous = qp
        return qp

    def finish_ctu(self, r_ctu, packet):
        self.rates.append(r_ctu)
        self.counts.append(self.bits(packet))


def ctu_grid(width, height):
    columns = (width + CTU_SIZE - 1) // CTU_SIZE
    rows = (height + CTU_SIZE - 1) // CTU_SIZE
    return columns, rows


def valid_blocks(width, height, column, row):
    w = min(CTU_SIZE, width - CTU_SIZE * column)
    h = min(CTU_SIZE, height - CTU_SIZE * row)
    return (w // 8) * (h // 8)


def stage_figures(width, height, column, row, bitdepth, t_end, kind="intra"):
    """Busy-cycle figures of a CTU of a kind ("intra", "clean" or "open") from the schedule table of the
    encoding specification.

    LOAD (frame build), SEARCH, REFINE and DECIDE are exact figures, to which a stage may add up to 64 cycles
    of fill and drain. RECON is an upper bound.
    """
    w = min(CTU_SIZE, width - CTU_SIZE * column)
    h = min(CTU_SIZE, height - CTU_SIZE * row)
    n8 = (w // 8) * (h // 8)
    n16 = (w // 16) * (h // 16)
    n32 = (w // 32) * (h // 32)
    n64 = int(w == CTU_SIZE and h == CTU_SIZE)
    groups = -(-w // 16) * -(-h // 16)
    sample_bytes = 2 if bitdepth > 8 else 1
    search = 35 * (4 * n32 + n16 + groups) + 3 * groups
    refine = 0
    fme = 0

    # Add the motion stages of a CTU that is searched
    if kind != "intra":
        search = max(search, COARSE_CYCLES + COARSE_START)
        refine = 64 + REFINE_POSITIONS * -(-h // 16)
        fme = FME_GROUP_CYCLES * (groups + n16 + 4 * n32 + 16 * n64)
    return {
        "load": (3 * h // 2) * -(-sample_bytes * w // 32) + 32,
        "search": search,
        "refine": refine,
        "decide": max(fme, t_end + MD_CLOSE_CYCLES),
        "recon": 40 * n8,
    }


def ctu_motion(planes, reference, column, row, qp, refresh, left):
    """Motion search of one CTU of a P picture, as motion.picture_motion does it in raster order.

    left is the refinement of the CTU to the left in the row, None at the row start or after an intra-only CTU.
    """
    kind = motion.ctu_kind(column, refresh)
    address = row * -(-reference.width // CTU_SIZE) + column
    entry = {"row": row, "column": column, "address": address, "qp": qp, "kind": kind}
    if kind == "intra":
        entry.update(coarse=None, c2=None, imv=None, fmv=None, imv_words=[0] * motion.IMV_WORDS,
                     fmv_words=[0] * motion.PU_COUNT)
        return entry

    # Search in two steps and refine every partition to quarter samples
    clean_x = CTU_SIZE * refresh[0] if kind == "clean" else None
    coarse = motion.coarse_search(planes, reference, row, column, qp)
    c2 = motion.left_center(left)
    imv = motion.refine(planes, reference, row, column, qp, (4 * coarse[0], 4 * coarse[1]), c2, clean_x)
    fmv = motion.fme(planes, reference, row, column, qp, imv, c2, reference.bit_depth, clean_x)
    imv_words = [motion.imv_word(*result[:4]) for result in imv]
    imv_words.append(motion.pack_fields(motion.IMV_FIELDS, {"valid": 1, "x": c2[0], "y": c2[1], "sad": 0}))
    entry.update(coarse=coarse, c2=c2, imv=imv, fmv=fmv, imv_words=imv_words,
                 fmv_words=[motion.fmv_word(*result) for result in fmv])
    return entry


def encode_picture(src, width, height, bitdepth, slice_qp, budget=MD_BUDGET_MAX, pic_index=0, rate_control=None,
                   ctu_qps=None, forced_intra=False, progress=None, reference=None, refresh=None, since_intra=0,
                   decide=None):
    """Encode one I or P picture through the model of every stage.

    src holds the source planes (luma, Cb, Cr) as arrays [y][x]. slice_qp is the frame command's slice QP,
    budget the MD_BUDGET register and pic_index the picture index. Every CTU takes the slice QP unless
    rate_control (a RateControl) or ctu_qps (a list of QP_n in raster order) says otherwise. forced_intra sets
    the PIC_START flag of a P command carried out as I. progress, when given, is called with a line of text
    after every CTU.

    reference, when given, holds the planes of the reference picture (the previous picture's reconstruction)
    and makes the picture a P picture. refresh is the commanded (R0, Rw), or None with REFRESH clear. PIC_START
    carries it in every picture, and in a P picture it places the refresh column and turns on constrained
    intra prediction. since_intra is the PIC_START count of pictures since the last I
    picture. decide, when given, takes the place of mode decision: it is called with the keywords column, row,
    qp, cand (the jv_ipre entries), motion (the CTU's entry of the motion search, None in an I picture) and
    neighbors, and returns a dict with at least words, r_ctu, passes, md_passes, t_end and b_eff.

    Returns a dict with records (the picture's (tuser, tdata, tlast) stream, PIC_START to PIC_END), recon
    (luma, Cb, Cr arrays), side (128 bytes per CTU address), done (done records in CTU order), ctus (per-CTU
    summaries) and the picture parameters.
    """
    if width % 8 or height % 8 or not 16 <= width <= 3840 or not 16 <= height <= 2160:
        raise ValueError(f"picture size {width}x{height} is not legal")
    if not MD_BUDGET_MIN <= budget <= MD_BUDGET_MAX:
        raise ValueError(f"budget {budget} outside {MD_BUDGET_MIN}..{MD_BUDGET_MAX}")
    low, high = quant.qp_range(bitdepth)
    if not low <= slice_qp <= high:
        raise ValueError(f"slice QP {slice_qp} outside {low}..{high} at {bitdepth} bits")
    planes = [np.asarray(plane, dtype=np.int64) for plane in src]
    if planes[0].shape != (height, width) or planes[1].shape != (height // 2, width // 2):
        raise ValueError("source planes do not match the picture size")

    columns, rows = ctu_grid(width, height)
    inter = reference is not None
    ref = None
    if inter:
        ref = motion.Reference(*reference, bitdepth)
        if (ref.width, ref.height) != (width, height):
            raise ValueError("the reference picture differs in size")
        if forced_intra:
            raise ValueError("a picture carried out as I has no reference")
    if refresh is not None and not (0 <= refresh[0] < columns and 0 < refresh[1] < 16):
        raise ValueError(f"refresh column {refresh} is not inside the picture")
    if rate_control is not None:
        rate_control.start([valid_blocks(width, height, c, r) for r in range(rows) for c in range(columns)])
    neighbors = md.NeighborMap(width, height)

    # Record the commanded refresh, which takes effect only in a P picture
    first, count = refresh if refresh is not None else (0, 0)
    refresh_columns = refresh if inter else None
    constrained = refresh_columns is not None
    state = rec.PictureState(width, height, bitdepth, constrained_intra=constrained, reference=ref)
    records = [rec.pic_start_record(width, height, bitdepth, pic_index, slice_qp, inter=inter,
                                    forced_intra=forced_intra, constrained_intra=constrained,
                                    refresh=refresh is not None, refresh_first=first, refresh_width=count,
                                    since_intra=since_intra if inter else 0)]
    side = []
    done = []
    ctus = []
    qp_pred = slice_qp

    for row in range(rows):
        left = None
        for column in range(columns):
            began = time.monotonic()
            address = row * columns + column
            if ctu_qps is not None:
                qp = ctu_qps[address]
            elif rate_control is not None:
                qp = rate_control.next_qp(address)
            else:
                qp = slice_qp

            # Search the motion of a P picture's CTU
            entry = None
            kind = "intra"
            if inter:
                entry = ctu_motion(planes, ref, column, row, qp, refresh_columns, left)
                kind = entry["kind"]
                left = entry["imv"]

            # Decide and reconstruct the CTU
            cand = ipre.ipre_ctu(planes[0], width, height, column, row, bitdepth)
            if decide is not None:
                decision = decide(column=column, row=row, qp=qp, cand=cand, motion=entry, neighbors=neighbors)
            elif inter:
                decision = md.md_ctu(planes[0], planes[1], planes[2], width, height, column, row, bitdepth, qp,
                                     budget, cand, is_p=True, neighbors=neighbors,
                                     inter=md.inter_ctu(ref, entry, refresh_columns))
            else:
                decision = md.md_ctu(planes[0], planes[1], planes[2], width, height, column, row, bitdepth, qp,
                                     budget, cand, neighbors=neighbors)
            in_refresh = refresh_columns is not None and kind == "intra"
            coded = rec.rec_ctu(state, planes, column, row, decision["words"], qp, qp_pred, pic_index,
                                refresh=in_refresh)
            if rate_control is not None:
                rate_control.finish_ctu(decision["r_ctu"], coded["records"])

            records += coded["records"]
            side.append(coded["side"])
            done.append(coded["done"])
            summary = {
                "address": address, "column": column, "row": row, "qp": qp, "qp_pred": qp_pred,
                "qp_last": coded["qp_last"], "beats": len(coded["records"]), "md_passes": decision["md_passes"],
                "passes": decision["passes"], "r_ctu": decision["r_ctu"], "t_end": decision["t_end"],
                "b_eff": decision["b_eff"], "cand": [entry["word"] for entry in cand],
                "decision": list(decision["words"]), "cus": coded["cus"], "kind": kind,
                "stages": stage_figures(width, height, column, row, bitdepth, decision["t_end"], kind),
            }
            if inter:
                summary.update(coarse=entry["coarse"], c2=entry["c2"], imv_words=entry["imv_words"],
                               fmv_words=entry["fmv_words"])
            ctus.append(summary)
            qp_pred = coded["qp_last"]
            if progress is not None:
                kind_text = f" {kind}" if inter else ""
                progress(f"CTU {address} ({column}, {row}){kind_text} QP {qp}: {len(coded['cus'])} CUs, "
                         f"{len(coded['records'])} records, passes {decision['passes']}, "
                         f"{time.monotonic() - began:.1f} s")

    records.append(rec.pic_end_record(pic_index, len(ctus)))
    recon = [plane.copy() for plane in state.recon]
    if any(plane.min() < 0 for plane in recon):
        raise AssertionError("part of the picture was not reconstructed")
    return {"width": width, "height": height, "bitdepth": bitdepth, "slice_qp": slice_qp, "pic_index": pic_index,
            "budget": budget, "inter": inter, "forced_intra": forced_intra, "refresh": refresh,
            "since_intra": since_intra if inter else 0, "records": records, "recon": recon, "side": side,
            "done": done, "ctus": ctus}


class Sequence:
    """Pictures in command order, with the reference, geometry and picture index that jv_ctl keeps.

    A P command is carried out as an I picture, with the forced-intra flag, when no valid reference exists
    (at the start or after abort) or when the size or bit depth differs from the previous picture's.
    """

    def __init__(self):
        self.reference = None
        self.geometry = None
        self.pic_index = 0
        self.since_intra = 0

    def encode(self, src, width, height, bitdepth, slice_qp, inter=False, refresh=None, **options):
        """Encode the picture of one frame command with the keywords of encode_picture."""
        geometry = (width, height, bitdepth)
        forced = inter and (self.reference is None or self.geometry != geometry)
        as_p = inter and not forced
        self.since_intra = self.since_intra + 1 if as_p else 0
        result = encode_picture(src, width, height, bitdepth, slice_qp, pic_index=self.pic_index,
                                forced_intra=forced, reference=self.reference if as_p else None,
                                refresh=refresh, since_intra=self.since_intra, **options)
        self.reference = result["recon"]
        self.geometry = geometry
        self.pic_index = (self.pic_index + 1) % 256
        return result

    def abort(self):
        """Account for a picture that started and was aborted: it took a picture index, and the reference is
        now invalid."""
        self.reference = None
        self.pic_index = (self.pic_index + 1) % 256


# Expected files for the testbench
def write_expected(result, folder, prefix=""):
    """Write the expected outputs of one picture into folder, every file name starting with prefix.

    records.txt   one record a line: tuser (hex), tlast, tdata (32 hex digits)
    listing.txt   the same records with their fields, for reading
    recon.yuv     the reconstruction, planar, in the format of the source clip
    side.hex      the side data, one byte a line, 128 lines per CTU in address order
    done.hex      one done record a line, 16 hex digits
    decision.hex  the 64 decision words of every CTU, 16 hex digits a line
    summary.txt   one "name value" pair a line (decimal, MD_PASSES in hex), with the busy-cycle figures of
                  every stage for the last CTU and their largest value over the picture, and the kind of
                  every CTU of a P picture

    A P picture also gets these, with a line of zeros for every word of an intra-only CTU:

    imv.hex       the 86 integer-motion words of every CTU, 10 hex digits a line
    fmv.hex       the 85 fractional-motion words of every CTU, 13 hex digits a line
    """
    folder = Path(folder)
    folder.mkdir(parents=True, exist_ok=True)
    with open(folder / f"{prefix}records.txt", "w") as handle:
        for kind, data, last in result["records"]:
            handle.write(f"{kind:x} {last} {data:032x}\n")
    with open(folder / f"{prefix}listing.txt", "w") as handle:
        for record in result["records"]:
            handle.write(rec.describe(record) + "\n")
    clips.write_frame(folder / f"{prefix}recon.yuv", result["recon"], result["bitdepth"])
    with open(folder / f"{prefix}side.hex", "w") as handle:
        for data in result["side"]:
            handle.writelines(f"{byte:02x}\n" for byte in data)
    with open(folder / f"{prefix}done.hex", "w") as handle:
        handle.writelines(f"{word:016x}\n" for word in result["done"])
    with open(folder / f"{prefix}decision.hex", "w") as handle:
        for ctu in result["ctus"]:
            handle.writelines(f"{word:016x}\n" for word in ctu["decision"])

    ctus = result["ctus"]
    with open(folder / f"{prefix}summary.txt", "w") as handle:
        handle.write(f"ctus {len(ctus)}\n")
        handle.write(f"records {len(result['records'])}\n")
        handle.write(f"beats_max {max(ctu['beats'] for ctu in ctus)}\n")
        handle.write(f"md_passes_last {ctus[-1]['md_passes']:x}\n")
        handle.write(f"qp_last {ctus[-1]['qp_last']}\n")
        for stage in STAGES:
            handle.write(f"{stage}_last {ctus[-1]['stages'][stage]}\n")
            handle.write(f"{stage}_max {max(ctu['stages'][stage] for ctu in ctus)}\n")
        for ctu in ctus:
            handle.write(f"ctu_beats_{ctu['address']} {ctu['beats']}\n")
            handle.write(f"ctu_qp_{ctu['address']} {ctu['qp']}\n")
            if result["inter"]:
                handle.write(f"ctu_kind_{ctu['address']} {ctu['kind']}\n")

    # Write the motion words of a P picture
    if result["inter"]:
        for name, key, bits in (("imv", "imv_words", motion.IMV_W), ("fmv", "fmv_words", motion.FMV_W)):
            digits = -(-bits // 4)
            with open(folder / f"{prefix}{name}.hex", "w") as handle:
                for ctu in ctus:
                    handle.writelines(f"{word:0{digits}x}\n" for word in ctu[key])


def main(argv=None):
    parser = argparse.ArgumentParser(description="Encode pictures of a clip with the reference model and write the "
                                                 "expected outputs of the testbench.")
    parser.add_argument("--src", required=True, help="raw planar 4:2:0 clip (16-bit LE samples at 10 bits)")
    parser.add_argument("--width", type=int, required=True)
    parser.add_argument("--height", type=int, required=True)
    parser.add_argument("--bitdepth", type=int, default=8, choices=(8, 10))
    parser.add_argument("--qp", type=int, required=True, help="slice QP")
    parser.add_argument("--out", required=True, help="folder of the expected files")
    parser.add_argument("--frame", type=int, default=0, help="first frame of the clip to encode")
    parser.add_argument("--frames", type=int, default=1, help="pictures to encode, one command each")
    parser.add_argument("--inter", action="store_true",
                        help="command every picture as P, so the first one is carried out as I")
    parser.add_argument("--refresh-width", type=int, default=0,
                        help="refresh width of the P commands, 0 for REFRESH clear; the first refresh column "
                             "starts at 0 and advances by this width at every picture")
    parser.add_argument("--pic-index", type=int, default=0, help="index of the first picture")
    parser.add_argument("--budget", type=int, default=MD_BUDGET_MAX, help="MD_BUDGET")
    parser.add_argument("--prefix", default="", help="prefix of every file name; with several pictures, "
                                                     "each one adds pic<n>_")
    parser.add_argument("--quiet", action="store_true")
    args = parser.parse_args(argv)

    def say(text):
        if not args.quiet:
            print(f"encoder: {text}", flush=True)

    columns = ctu_grid(args.width, args.height)[0]
    sequence = Sequence()
    sequence.pic_index = args.pic_index
    first_column = 0
    for number in range(args.frames):
        frame = args.frame + number
        src = clips.read_frame(args.src, args.width, args.height, args.bitdepth, frame)
        refresh = None
        if args.refresh_width:
            refresh = (first_column, args.refresh_width)
            first_column = (first_column + args.refresh_width) % columns
        say(f"frame {frame} of {args.src}, {args.width}x{args.height}, {args.bitdepth} bits, QP {args.qp}, "
            f"{'P' if args.inter else 'I'} command, refresh {refresh}")
        result = sequence.encode(src, args.width, args.height, args.bitdepth, args.qp, inter=args.inter,
                                 refresh=refresh, budget=args.budget, progress=say)
        prefix = args.prefix if args.frames == 1 else f"{args.prefix}pic{number}_"
        write_expected(result, args.out, prefix)
        say(f"{len(result['records'])} records of {len(result['ctus'])} CTUs written to {args.out} "
            f"with prefix '{prefix}'")
    return 0


if __name__ == "__main__":
    sys.exit(main())
