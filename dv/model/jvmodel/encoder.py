"""Picture-level model of the pipeline."""

import argparse
import sys
import time
from pathlib import Path

import numpy as np

from . import clips, ipre, md, quant, rec
from .tables import MD_BUDGET_MAX, MD_BUDGET_MIN, MD_CLOSE_CYCLES

CTU_SIZE = 64
RC_OFFSET_LIMIT = 12
STAGES = ("load", "search", "refine", "decide", "recon")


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
        qp = min(max(self.previous + move, self.qmin), self.qmax)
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


def stage_figures(width, height, column, row, bitdepth, t_end):
    """Busy-cycle figures of an intra-only CTU from the schedule table of the encoding specification.

    LOAD (frame build), SEARCH and DECIDE are exact figures, to which a stage may add up to 64 cycles of fill
    and drain. REFINE does no work on an intra-only CTU. RECON is an upper bound.
    """
    w = min(CTU_SIZE, width - CTU_SIZE * column)
    h = min(CTU_SIZE, height - CTU_SIZE * row)
    n8 = (w // 8) * (h // 8)
    n16 = (w // 16) * (h // 16)
    n32 = (w // 32) * (h // 32)
    groups = -(-w // 16) * -(-h // 16)
    sample_bytes = 2 if bitdepth > 8 else 1
    return {
        "load": (3 * h // 2) * -(-sample_bytes * w // 32) + 32,
        "search": 35 * (4 * n32 + n16 + groups) + 3 * groups,
        "refine": 0,
        "decide": t_end + MD_CLOSE_CYCLES,
        "recon": 40 * n8,
    }


def encode_picture(src, width, height, bitdepth, slice_qp, budget=MD_BUDGET_MAX, pic_index=0, rate_control=None,
                   ctu_qps=None, forced_intra=False, progress=None):
    """Encode one I picture through the model of every stage.

    src holds the source planes (luma, Cb, Cr) as arrays [y][x]. slice_qp is the frame command's slice QP,
    budget the MD_BUDGET register and pic_index the picture index. Every CTU takes the slice QP unless
    rate_control (a RateControl) or ctu_qps (a list of QP_n in raster order) says otherwise. forced_intra sets
    the PIC_START flag of a P command carried out as I. progress, when given, is called with a line of text
    after every CTU.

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
    if rate_control is not None:
        rate_control.start([valid_blocks(width, height, c, r) for r in range(rows) for c in range(columns)])
    neighbors = md.NeighborMap(width, height)
    state = rec.PictureState(width, height, bitdepth)
    records = [rec.pic_start_record(width, height, bitdepth, pic_index, slice_qp, forced_intra=forced_intra)]
    side = []
    done = []
    ctus = []
    qp_pred = slice_qp

    for row in range(rows):
        for column in range(columns):
            began = time.monotonic()
            address = row * columns + column
            if ctu_qps is not None:
                qp = ctu_qps[address]
            elif rate_control is not None:
                qp = rate_control.next_qp(address)
            else:
                qp = slice_qp

            # Run the stages of one CTU
            cand = ipre.ipre_ctu(planes[0], width, height, column, row, bitdepth)
            decision = md.md_ctu(planes[0], planes[1], planes[2], width, height, column, row, bitdepth, qp,
                                 budget, cand, neighbors=neighbors)
            coded = rec.rec_ctu(state, planes, column, row, decision["words"], qp, qp_pred, pic_index)
            if rate_control is not None:
                rate_control.finish_ctu(decision["r_ctu"], coded["records"])

            records += coded["records"]
            side.append(coded["side"])
            done.append(coded["done"])
            ctus.append({
                "address": address, "column": column, "row": row, "qp": qp, "qp_pred": qp_pred,
                "qp_last": coded["qp_last"], "beats": len(coded["records"]), "md_passes": decision["md_passes"],
                "passes": decision["passes"], "r_ctu": decision["r_ctu"], "t_end": decision["t_end"],
                "b_eff": decision["b_eff"], "cand": [entry["word"] for entry in cand],
                "decision": list(decision["words"]), "cus": coded["cus"],
                "stages": stage_figures(width, height, column, row, bitdepth, decision["t_end"]),
            })
            qp_pred = coded["qp_last"]
            if progress is not None:
                progress(f"CTU {address} ({column}, {row}) QP {qp}: {len(coded['cus'])} CUs, "
                         f"{len(coded['records'])} records, passes {decision['passes']}, "
                         f"{time.monotonic() - began:.1f} s")

    records.append(rec.pic_end_record(pic_index, len(ctus)))
    recon = [plane.copy() for plane in state.recon]
    if any(plane.min() < 0 for plane in recon):
        raise AssertionError("part of the picture was not reconstructed")
    return {"width": width, "height": height, "bitdepth": bitdepth, "slice_qp": slice_qp, "pic_index": pic_index,
            "budget": budget, "records": records, "recon": recon, "side": side, "done": done, "ctus": ctus}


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
                  every stage for the last CTU and their largest value over the picture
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


def main(argv=None):
    parser = argparse.ArgumentParser(description="Encode one I picture with the reference model and write the "
                                                 "expected outputs of the testbench.")
    parser.add_argument("--src", required=True, help="raw planar 4:2:0 clip (16-bit LE samples at 10 bits)")
    parser.add_argument("--width", type=int, required=True)
    parser.add_argument("--height", type=int, required=True)
    parser.add_argument("--bitdepth", type=int, default=8, choices=(8, 10))
    parser.add_argument("--qp", type=int, required=True, help="slice QP")
    parser.add_argument("--out", required=True, help="folder of the expected files")
    parser.add_argument("--frame", type=int, default=0, help="frame of the clip to encode")
    parser.add_argument("--pic-index", type=int, default=0)
    parser.add_argument("--budget", type=int, default=MD_BUDGET_MAX, help="MD_BUDGET")
    parser.add_argument("--prefix", default="", help="prefix of every file name")
    parser.add_argument("--quiet", action="store_true")
    args = parser.parse_args(argv)

    def say(text):
        if not args.quiet:
            print(f"encoder: {text}", flush=True)

    src = clips.read_frame(args.src, args.width, args.height, args.bitdepth, args.frame)
    say(f"frame {args.frame} of {args.src}, {args.width}x{args.height}, {args.bitdepth} bits, QP {args.qp}")
    result = encode_picture(src, args.width, args.height, args.bitdepth, args.qp, args.budget, args.pic_index,
                            progress=say)
    write_expected(result, args.out, args.prefix)
    say(f"{len(result['records'])} records of {len(result['ctus'])} CTUs written to {args.out}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
