#!/usr/bin/env python3
"""Use case 3: the layers' unpacking and BT.709 conversion against ffmpeg."""

import argparse
import shutil
import subprocess
import sys
import tempfile
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[3]
LIMIT = 2  # LSB at 8 bits

YUV = ("nv12", "nv21", "uyvy", "yuy2", "p010")

# Byte order and bit layout of each format as ffmpeg names it
PIX_FMT = {
    "nv12": "nv12",
    "nv21": "nv21",
    "uyvy": "uyvy422",
    "yuy2": "yuyv422",
    "p010": "p010le",
    "argb8888": "bgra",
    "abgr8888": "rgba",
    "rgba8888": "abgr",
    "bgra8888": "argb",
    "rgb888": "bgr24",
    "rgb565": "rgb565le",
    "argb1555": "rgb555le",
    "argb4444": "rgb444le",
    "argb2101010": "x2rgb10le",
    "index8": "pal8",
}

# Chroma sited on the even luma columns and rows, upsampled linearly
SCALE = ("scale=w={w}:h={h}:in_color_matrix=bt709:in_range=tv:out_range=pc:"
         "in_h_chr_pos=0:in_v_chr_pos=0:flags=bilinear+accurate_rnd+full_chroma_int+full_chroma_inp")
SCALE_RGB = "scale=w={w}:h={h}:flags=accurate_rnd+full_chroma_int+full_chroma_inp"


def cases_of(formats):
    """Capture names: YUV on V0, INDEX8 on G0, the RGB formats on both."""
    cases = []
    for name in formats:
        if name != "index8":
            cases.append(f"{name}_v0")
        if name not in YUV:
            cases.append(f"{name}_g0")
    return cases


def port_rgb8(path, width, height):
    """Port values {R, G, B} of 10 bits each, rounded to 8 bits."""
    words = np.fromfile(path, dtype="<u4")
    if words.size != width * height:
        raise ValueError(f"{path.name}: {words.size} pixels, expected {width * height}")
    rgb10 = np.stack([(words >> 20) & 0x3FF, (words >> 10) & 0x3FF, words & 0x3FF], axis=-1).astype(np.int32)
    return np.minimum((rgb10 + 2) >> 2, 255).reshape(height, width, 3)


def pad_420(source, name, width, height, work):
    """The 4:2:0 surface with its last luma rows and chroma row repeated below it.

    The specification clamps the chroma row below the crop to its last row, while swscale moves a filter
    that reaches past the bottom edge up into the surface; with the repeated rows both take the last row.
    """
    sample = 2 if name == "p010" else 1
    data = np.fromfile(source, dtype=np.uint8)
    luma_bytes = width * height * sample
    chroma_rows = (height + 1) // 2
    row_bytes = ((width + 1) // 2) * 2 * sample
    luma = data[:luma_bytes].reshape(height, width * sample)
    chroma = data[luma_bytes:].reshape(chroma_rows, row_bytes)
    if height % 2:
        luma = np.vstack([luma, luma[-1:]])
    luma = np.vstack([luma, luma[-1:], luma[-1:]])
    chroma = np.vstack([chroma, chroma[-1:]])
    padded = work / f"{source.stem}.padded.raw"
    np.concatenate([luma.ravel(), chroma.ravel()]).tofile(padded)
    return padded, luma.shape[0]


def ffmpeg_rgb8(ffmpeg, source, name, width, height, work):
    out = work / f"{source.stem}.rgb"
    rows = height
    if name in ("nv12", "nv21", "p010"):
        source, rows = pad_420(source, name, width, height, work)
    scale = SCALE if name in YUV else SCALE_RGB
    command = [ffmpeg, "-v", "error", "-y", "-f", "rawvideo", "-pix_fmt", PIX_FMT[name], "-s", f"{width}x{rows}",
               "-i", str(source), "-vf", scale.format(w=width, h=rows), "-f", "rawvideo", "-pix_fmt", "rgb24",
               str(out)]
    subprocess.run(command, check=True)
    data = np.fromfile(out, dtype=np.uint8)
    if data.size != width * rows * 3:
        raise ValueError(f"ffmpeg wrote {data.size} bytes for {name}, expected {width * rows * 3}")
    return data.reshape(rows, width, 3)[:height].astype(np.int32)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=41)
    parser.add_argument("--formats", default=",".join(YUV),
                        help="comma-separated formats, by default the YUV ones")
    parser.add_argument("--keep", help="keep the surfaces and frames in this folder")
    args = parser.parse_args()

    formats = [name for name in args.formats.split(",") if name]
    unknown = [name for name in formats if name not in PIX_FMT]
    if unknown or not formats:
        print(f"FAIL: unknown formats {', '.join(unknown) or '(none given)'}")
        return 1
    expected = cases_of(formats)

    ffmpeg = shutil.which("ffmpeg")
    if not ffmpeg:
        print("FAIL: ffmpeg not found on PATH")
        return 1

    work = Path(args.keep) if args.keep else Path(tempfile.mkdtemp(prefix="uc3_"))
    work.mkdir(parents=True, exist_ok=True)
    print(f"uc3: capturing the surfaces and port frames in {work}", flush=True)
    bench = subprocess.run(["dv/tests/top/run.sh", "uc3_capture", f"+seed={args.seed}", f"+dump={work}",
                            f"+formats={','.join(formats)}"], cwd=ROOT)
    manifest = work / "manifest.txt"
    if not manifest.exists():
        print("FAIL: the capture wrote no manifest")
        return 1

    failed = bench.returncode != 0
    if failed:
        print("uc3: the capture did not pass; its frames are compared all the same")
    worst = 0
    compared = []
    for line in manifest.read_text().splitlines():
        case, name, width, height = line.split()
        width, height = int(width), int(height)
        reference = ffmpeg_rgb8(ffmpeg, work / f"{case}.raw", name, width, height, work)
        port = port_rgb8(work / f"{case}.port", width, height)
        model = port_rgb8(work / f"{case}.model", width, height)
        error = np.abs(port - reference)
        model_error = int(np.abs(model - reference).max())
        y, x, c = np.unravel_index(int(error.argmax()), error.shape)
        print(f"uc3: {case} as {PIX_FMT[name]} {width}x{height}: port against ffmpeg at most {int(error.max())} LSB "
              f"(mean {error.mean():.3f}, worst at ({x}, {y}) component {c}: port {port[y, x, c]}, "
              f"ffmpeg {reference[y, x, c]}); model against ffmpeg at most {model_error} LSB", flush=True)
        worst = max(worst, int(error.max()))
        compared.append(case)
        if error.max() > LIMIT:
            print(f"uc3: {case} is over the limit of {LIMIT} LSB")
            failed = True
    if compared != expected:
        print(f"uc3: compared {' '.join(compared) or 'nothing'}, expected {' '.join(expected)}")
        failed = True
    if not args.keep:
        shutil.rmtree(work, ignore_errors=True)
    print(f"uc3: worst error {worst} LSB at 8 bits over {len(compared)} captures, limit {LIMIT}")
    print(f"{'FAIL' if failed else 'PASS'} uc3_ffmpeg seed {args.seed}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
