#!/usr/bin/env python3
"""Scaler accuracy against a double-precision model."""

import sys
from pathlib import Path

try:
    import numpy as np
except ImportError:
    sys.exit("FAIL: the scaler's accuracy check needs NumPy")

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "lib"))
from accuracy_verdict import arguments, verdict  # noqa: E402

PHASES = 64
TOP = 4095
COMPONENTS = ("a", "c0", "c1", "c2")
STEP_UP, STEP_DOWN = 0x1000, 0x40000
SWEEPS = ("accuracy", "accuracy_any_filter")
CONTRAST_FRAMES = 20


class DumpError(Exception):
    pass


def read_frames(path):
    """Yield every frame of a scaler dump."""
    frame = None
    try:
        dump = open(path)
    except OSError as error:
        raise DumpError(f"cannot read {path}: {error.strerror}") from None
    with dump:
        for number, line in enumerate(dump, 1):
            fields = line.split()
            if not fields:
                continue
            try:
                tag = fields[0]
                if tag == "frame":
                    if frame is not None:
                        raise ValueError
                    src_w, src_h, out_w, out_h, hphase, vphase, hstep, vstep = map(int, fields[1:])
                    frame = {
                        "src": (src_w, src_h), "out": (out_w, out_h),
                        "phase": (hphase, vphase), "step": (hstep, vstep),
                        "h": np.zeros((PHASES, 6)), "v": np.zeros((PHASES, 4)),
                        "in": np.zeros((src_h, src_w, 4)), "seen": np.zeros((out_h, out_w, 4)),
                        "rows": set(),
                    }
                elif tag in ("h", "v"):
                    frame[tag][int(fields[1])] = [int(c) for c in fields[2:]]
                elif tag in ("in", "out"):
                    image = frame["in" if tag == "in" else "seen"]
                    row = int(fields[1])
                    image[row] = np.array([int(c) for c in fields[2:]], dtype=float).reshape(image.shape[1], 4)
                    frame["rows"].add((tag, row))
                elif tag == "end":
                    if len(frame["rows"]) != frame["src"][1] + frame["out"][1]:
                        raise ValueError
                    yield frame
                    frame = None
                else:
                    raise ValueError
            except (ValueError, IndexError, TypeError):
                raise DumpError(f"{path}:{number}: unexpected line") from None
    if frame is not None:
        raise DumpError(f"{path}: last frame not ended")


def positions(phase, step, count):
    """Integer sample and phase of each output position."""
    pos = [phase + k * step for k in range(count)]
    return np.array([p >> 16 for p in pos]), np.array([(p >> 10) & 63 for p in pos])


def taps_at(frame):
    """Source rows and columns under every output position, with their phases."""
    src_w, src_h = frame["src"]
    out_w, out_h = frame["out"]
    n, vphase = positions(frame["phase"][1], frame["step"][1], out_h)
    rows = np.clip(n[:, None] + np.arange(-1, 3)[None, :], 0, src_h - 1)
    n, hphase = positions(frame["phase"][0], frame["step"][0], out_w)
    cols = np.clip(n[:, None] + np.arange(-2, 4)[None, :], 0, src_w - 1)
    return rows, vphase, cols, hphase


def model(frame):
    """Filter in double precision with the quantized taps and clamp once, at the end."""
    rows, vphase, cols, hphase = taps_at(frame)
    vertical = np.einsum("jt,jtxc->jxc", frame["v"][vphase] / 256, frame["in"][rows])
    horizontal = np.einsum("it,jitc->jic", frame["h"][hphase] / 256, vertical[:, cols])
    return np.clip(horizontal, 0, TOP)


def describe(index, frame, expected, y, x, c):
    """Settings, stimulus, expected and seen value of one output component."""
    rows, vphase, cols, hphase = taps_at(frame)
    patch = frame["in"][np.ix_(rows[y], cols[x])][:, :, c].astype(int).tolist()
    vtaps = frame["v"][vphase[y]].astype(int).tolist()
    htaps = frame["h"][hphase[x]].astype(int).tolist()
    (src_w, src_h), (out_w, out_h) = frame["src"], frame["out"]
    return (f"frame {index}: {src_w}x{src_h} to {out_w}x{out_h}, steps 0x{frame['step'][0]:x} 0x{frame['step'][1]:x}, "
            f"phases {frame['phase'][0]} {frame['phase'][1]}; output ({x}, {y}) component {COMPONENTS[c]} at "
            f"phases {hphase[x]} {vphase[y]}, vertical taps {vtaps}, horizontal taps {htaps}; source rows "
            f"{rows[y].tolist()} columns {cols[x].tolist()} {patch}; model {expected[y, x, c]:.4f}, "
            f"seen {frame['seen'][y, x, c]:.0f}")


def main():
    args = arguments(__doc__, "frames")
    sweep = args.test in SWEEPS

    worst, where = -1.0, ""
    worst_by = {"high-contrast": 0.0, "other": 0.0}
    by_ratio = {}
    phases_by_ratio = {}
    frames = compared = contrast = skipped = 0
    try:
        for index, frame in enumerate(read_frames(args.dump)):
            frames += 1

            # Skip filters that are not normalized, which the sweeps never write
            normalized = all(np.all(frame[axis].sum(axis=1) == 256) for axis in ("h", "v"))
            if not normalized:
                if sweep:
                    print(f"FAIL: frame {index}: taps do not sum to 256 in every phase")
                    return 1
                skipped += 1
                continue
            compared += 1

            # Compare with the model
            expected = model(frame)
            error = np.abs(frame["seen"] - expected)
            high_contrast = bool(np.all((frame["in"] == 0) | (frame["in"] == TOP)))
            lobes = bool((frame["h"] < 0).any() or (frame["v"] < 0).any())
            contrast += high_contrast and lobes
            kind = "high-contrast" if high_contrast else "other"
            worst_by[kind] = max(worst_by[kind], float(error.max()))

            # Record the ratios and phases reached
            _, vphase, _, hphase = taps_at(frame)
            for axis, step, phase in (("h", frame["step"][0], hphase), ("v", frame["step"][1], vphase)):
                key = (axis, step)
                by_ratio[key] = max(by_ratio.get(key, 0.0), float(error.max()))
                phases_by_ratio.setdefault(key, set()).update(phase.tolist())

            # Keep the worst output
            if error.max() > worst:
                y, x, c = np.unravel_index(np.argmax(error), error.shape)
                worst, where = float(error.max()), describe(index, frame, expected, y, x, c)
            if frames % 200 == 0:
                print(f"accuracy: {frames} frames read, {compared} compared", flush=True)
    except DumpError as error:
        print(f"FAIL: {error}")
        return 1

    if compared == 0:
        print("FAIL: the dump holds no frame with normalized taps")
        return 1

    # Report the ratios of a sweep, or the content of a random run
    if sweep:
        print("accuracy: worst error per step (LSB at 12 bits)")
        for (axis, step), error in sorted(by_ratio.items()):
            print(f"  {axis} step 0x{step:05x} (ratio {65536 / step:7.4f}): {error:.4f}, "
                  f"{len(phases_by_ratio[(axis, step)])} phases")
    print(f"accuracy: {frames} frames, {compared} compared, {skipped} skipped for taps not summing to 256, "
          f"{contrast} of 0 and {TOP} only under filters with negative taps")
    print(f"accuracy: worst error {worst_by['high-contrast']:.4f} LSB on 0 and {TOP} only, "
          f"{worst_by['other']:.4f} LSB on other content")
    print(f"accuracy: worst error {worst:.4f} LSB at {where}")

    # Require every phase in each direction and both ends of the ratio range
    gaps = []
    for axis in ("h", "v"):
        steps = [step for (along, step) in by_ratio if along == axis]
        reached = set().union(*(phases_by_ratio[(axis, step)] for step in steps))
        if len(reached) < PHASES:
            gaps.append(f"{axis}: {PHASES - len(reached)} phases never used")
        if min(steps) > STEP_UP or max(steps) < STEP_DOWN:
            gaps.append(f"{axis}: steps 0x{min(steps):x} to 0x{max(steps):x} miss an end of the range")
        if sweep:
            gaps += [f"{axis} step 0x{step:x}: {PHASES - len(phases_by_ratio[(axis, step)])} phases never used"
                     for step in steps if len(phases_by_ratio[(axis, step)]) < PHASES]
    if not sweep and contrast < CONTRAST_FRAMES:
        gaps.append(f"{contrast} frames of 0 and {TOP} only under filters with negative taps, "
                    f"{CONTRAST_FRAMES} needed")
    if gaps:
        print(f"FAIL: the dump does not cover the requirement ({'; '.join(gaps)})")
        return 1
    return verdict(worst, "scaler")


if __name__ == "__main__":
    sys.exit(main())
