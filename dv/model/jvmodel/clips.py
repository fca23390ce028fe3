"""Test clips from ffmpeg."""

import argparse
import shutil
import subprocess
import sys
from pathlib import Path

import numpy as np

KINDS = ("testsrc2", "smptebars", "gradients", "noise", "scroll", "pan")
PIXEL_FORMATS = {8: "yuv420p", 10: "yuv420p10le"}
FRAME_RATE = 25
PAN_MARGIN = 64

# Make every run produce the same bytes: one thread, no dithering that depends on the CPU
DETERMINISM = ["-threads", "1", "-filter_threads", "1", "-filter_complex_threads", "1",
               "-sws_flags", "bitexact+accurate_rnd+full_chroma_int", "-fflags", "+bitexact",
               "-flags", "+bitexact"]


def ffmpeg_path():
    path = shutil.which("ffmpeg")
    if path is None:
        raise RuntimeError("ffmpeg is not installed, so no clip can be generated")
    return path


def noise_expression(seed, top):
    # Reseed at the first sample of every frame, so each frame depends only on the seed and its number
    return f"'if(eq(X,0)*eq(Y,0),st(1,{seed}+N*7919+1),0);floor(random(1)*{top})'"


def filter_graph(kind, width, height, bitdepth, seed):
    """ffmpeg source and filters of a clip kind."""
    fmt = PIXEL_FORMATS[bitdepth]
    size = f"{width}x{height}"
    if kind == "testsrc2":
        return f"testsrc2=s={size}:r={FRAME_RATE},format={fmt}"
    if kind == "smptebars":
        return f"smptebars=s={size}:r={FRAME_RATE},format={fmt}"
    if kind == "gradients":
        # Give every parameter, because the source's own seed does not make it repeatable
        rng = np.random.default_rng(seed)
        colors = ":".join(f"c{index}=0x{int(rng.integers(0, 1 << 24)):06x}" for index in range(3))
        points = (f"x0={int(rng.integers(0, width))}:y0={int(rng.integers(0, height))}:"
                  f"x1={int(rng.integers(0, width))}:y1={int(rng.integers(0, height))}")
        return f"gradients=s={size}:r={FRAME_RATE}:n=3:{colors}:{points}:speed=0.05,format={fmt}"
    if kind == "noise":
        top = 1 << bitdepth
        planes = ":".join(f"{plane}={noise_expression(seed + offset, top)}"
                          for offset, plane in enumerate(("lum", "cb", "cr")))
        return f"color=c=gray:s={size}:r={FRAME_RATE},format={fmt},geq={planes}"
    if kind == "scroll":
        return f"testsrc2=s={size}:r={FRAME_RATE},scroll=h=0.03:v=0.02,format={fmt}"
    if kind == "pan":
        wide = f"{width + PAN_MARGIN}x{height + PAN_MARGIN}"
        return (f"smptehdbars=s={wide}:r={FRAME_RATE},drawgrid=w=23:h=17:t=2:c=white,"
                f"crop=w={width}:h={height}:x='mod(6*n,{PAN_MARGIN})':y='mod(2*n,{PAN_MARGIN})',format={fmt}")
    raise ValueError(f"no clip kind {kind}; choose one of {', '.join(KINDS)}")


def frame_bytes(width, height, bitdepth):
    samples = width * height + 2 * (width // 2) * (height // 2)
    return samples * (2 if bitdepth > 8 else 1)


def make_clip(kind, width, height, bitdepth, frames, path, seed=1):
    """Write frames of a clip as raw planar 4:2:0 (one byte a sample at 8 bits, 16-bit LE at 10 bits)."""
    if width % 8 or height % 8:
        raise ValueError(f"clip size {width}x{height} is not a multiple of 8")
    if bitdepth not in PIXEL_FORMATS:
        raise ValueError(f"bit depth {bitdepth} is not 8 or 10")
    path = Path(path)
    command = [ffmpeg_path(), "-hide_banner", "-loglevel", "error", "-nostdin", "-y", *DETERMINISM,
               "-f", "lavfi", "-i", filter_graph(kind, width, height, bitdepth, seed),
               "-frames:v", str(frames), "-pix_fmt", PIXEL_FORMATS[bitdepth], "-f", "rawvideo", str(path)]
    result = subprocess.run(command, capture_output=True, text=True)
    if result.returncode != 0:
        raise RuntimeError(f"ffmpeg failed ({result.returncode}): {result.stderr.strip()}")
    expected = frames * frame_bytes(width, height, bitdepth)
    if not path.exists() or path.stat().st_size != expected:
        size = path.stat().st_size if path.exists() else 0
        raise RuntimeError(f"ffmpeg wrote {size} bytes to {path}, expected {expected}")
    return path


def read_frame(path, width, height, bitdepth, index=0):
    """Planes (luma, Cb, Cr) of one frame as int64 arrays [y][x]."""
    dtype = np.dtype("<u2") if bitdepth > 8 else np.dtype(np.uint8)
    count = frame_bytes(width, height, bitdepth) // dtype.itemsize
    data = np.fromfile(path, dtype=dtype, count=count, offset=index * count * dtype.itemsize)
    if data.size != count:
        raise ValueError(f"{path} has no complete frame {index}")
    data = data.astype(np.int64) & ((1 << bitdepth) - 1)
    luma = width * height
    chroma = (width // 2) * (height // 2)
    return (data[:luma].reshape(height, width),
            data[luma:luma + chroma].reshape(height // 2, width // 2),
            data[luma + chroma:].reshape(height // 2, width // 2))


def write_frame(path, planes, bitdepth, append=False):
    dtype = np.dtype("<u2") if bitdepth > 8 else np.uint8
    with open(path, "ab" if append else "wb") as handle:
        for plane in planes:
            values = np.asarray(plane, dtype=np.int64)
            if values.min() < 0 or values.max() >= 1 << bitdepth:
                raise ValueError(f"sample outside the {bitdepth}-bit range")
            handle.write(values.astype(dtype).tobytes())


def main(argv=None):
    parser = argparse.ArgumentParser(description="Generate a raw 4:2:0 test clip with ffmpeg.")
    parser.add_argument("--kind", required=True, choices=KINDS)
    parser.add_argument("--width", type=int, required=True)
    parser.add_argument("--height", type=int, required=True)
    parser.add_argument("--bitdepth", type=int, default=8, choices=(8, 10))
    parser.add_argument("--frames", type=int, default=1)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args(argv)
    make_clip(args.kind, args.width, args.height, args.bitdepth, args.frames, args.out, args.seed)
    print(f"clips: {args.kind} {args.width}x{args.height} {args.bitdepth} bits, {args.frames} frames in {args.out}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
