#!/usr/bin/env python3
"""Scaler accuracy against a double-precision model."""

import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "lib"))
from accuracy_verdict import dump_path, verdict  # noqa: E402

PHASES = 64
V_MAX = 65535 / 16


def read_frames(path):
    """Yield every frame of a scaler dump."""
    frame = None
    with open(path) as dump:
        for number, line in enumerate(dump, 1):
            fields = line.split()
            if not fields:
                continue
            tag = fields[0]
            if tag == "frame":
                src_w, src_h, out_w, out_h, hphase, vphase, hstep, vstep = map(int, fields[1:9])
                frame = {
                    "src": (src_w, src_h), "out": (out_w, out_h),
                    "phase": (hphase, vphase), "step": (hstep, vstep),
                    "h": np.zeros((PHASES, 6)), "v": np.zeros((PHASES, 4)),
                    "in": np.zeros((src_h, src_w, 4)), "seen": np.zeros((out_h, out_w, 4)),
                }
            elif tag in ("h", "v"):
                frame[tag][int(fields[1])] = [int(c) for c in fields[2:]]
            elif tag in ("in", "out"):
                row = np.array([int(c) for c in fields[2:]], dtype=float).reshape(-1, 4)
                frame["in" if tag == "in" else "seen"][int(fields[1])] = row
            elif tag == "end":
                yield frame
                frame = None
            else:
                sys.exit(f"FAIL: {path}:{number}: unexpected line")
    if frame is not None:
        sys.exit(f"FAIL: {path}: last frame not ended")


def positions(phase, step, count):
    """Integer sample and phase of each output position."""
    pos = [phase + k * step for k in range(count)]
    return np.array([p >> 16 for p in pos]), np.array([(p >> 10) & 63 for p in pos])


def scale(frame):
    """The specification's filter in real arithmetic, with its clamps."""
    src = frame["in"]
    src_h, src_w = src.shape[:2]
    out_w, out_h = frame["out"]
    hphase, vphase = frame["phase"]
    hstep, vstep = frame["step"]

    # Filter vertically
    n, ph = positions(vphase, vstep, out_h)
    rows = np.clip(n[:, None] + np.arange(-1, 3)[None, :], 0, src_h - 1)
    taps = frame["v"][ph]
    vert = np.einsum("jt,jtxc->jxc", taps, src[rows]) / 256
    vert = np.clip(vert, 0, V_MAX)

    # Filter horizontally
    n, ph = positions(hphase, hstep, out_w)
    cols = np.clip(n[:, None] + np.arange(-2, 4)[None, :], 0, src_w - 1)
    taps = frame["h"][ph]
    horiz = np.einsum("it,jitc->jic", taps, vert[:, cols]) / 256
    return np.clip(horiz, 0, 4095)


def main():
    dump = dump_path(__doc__, "frames")

    worst = (-1.0, None)
    by_ratio = {}
    seen_phases = {}
    frames = 0
    for index, frame in enumerate(read_frames(dump)):
        frames += 1

        # Only normalized filters say anything about accuracy
        for tag in ("h", "v"):
            sums = frame[tag].sum(axis=1)
            if not np.all(sums == 256):
                sys.exit(f"FAIL: frame {index}: {tag} taps do not sum to 256 in every phase")

        error = np.abs(frame["seen"] - scale(frame))
        hstep, vstep = frame["step"]
        for axis, step, phase, count in (("h", hstep, frame["phase"][0], frame["out"][0]),
                                         ("v", vstep, frame["phase"][1], frame["out"][1])):
            seen_phases.setdefault((axis, step), set()).update(positions(phase, step, count)[1].tolist())
        for key in (("h", hstep), ("v", vstep)):
            by_ratio[key] = max(by_ratio.get(key, 0.0), float(error.max()))
        if error.max() > worst[0]:
            y, x, c = np.unravel_index(np.argmax(error), error.shape)
            n_h, ph_h = positions(frame["phase"][0], hstep, x + 1)
            n_v, ph_v = positions(frame["phase"][1], vstep, y + 1)
            magnitude = np.abs(frame["h"][ph_h[-1]]).sum()
            where = (f"frame {index}, steps 0x{hstep:x} 0x{vstep:x}, output ({x}, {y}) component "
                     f"{'a c0 c1 c2'.split()[c]}, phases {ph_h[-1]} {ph_v[-1]} (horizontal taps' magnitudes "
                     f"sum to {magnitude:.0f}), seen {frame['seen'][y, x, c]:.0f}, model {scale(frame)[y, x, c]:.4f}")
            worst = (float(error.max()), where)
        if frames % 200 == 0:
            print(f"accuracy: {frames} frames checked", flush=True)

    if frames == 0:
        sys.exit("FAIL: the dump holds no frame")

    # Report every ratio
    print("accuracy: worst error per step (LSB at 12 bits)")
    for (axis, step), error in sorted(by_ratio.items()):
        print(f"  {axis} step 0x{step:05x} (ratio {65536 / step:7.4f}): {error:.4f}, "
              f"{len(seen_phases[(axis, step)])} phases")
    print(f"accuracy: {frames} frames, worst error {worst[0]:.4f} LSB at {worst[1]}")

    missing = [f"{axis} 0x{step:x}" for (axis, step), phases in seen_phases.items() if len(phases) < PHASES]
    if missing:
        print(f"FAIL: not every phase reached for {', '.join(missing)}")
        return 1
    return verdict(worst[0], "scaler")


if __name__ == "__main__":
    sys.exit(main())
