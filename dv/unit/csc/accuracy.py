#!/usr/bin/env python3
"""Color matrix accuracy against a double-precision model."""

import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "lib"))
from accuracy_verdict import dump_path, verdict  # noqa: E402


def read_blocks(path):
    """Yield (settings, inputs, outputs) for every block of a matrix dump."""
    settings, pixels = None, []
    with open(path) as dump:
        for number, line in enumerate(dump, 1):
            fields = line.split()
            if not fields:
                continue
            if fields[0] == "cfg":
                if settings is not None and pixels:
                    yield settings, np.array(pixels, dtype=float)
                values = [int(v) for v in fields[1:]]
                settings = {
                    "range_en": values[0], "y_en": values[1], "y_range": values[2],
                    "uv_en": values[3], "uv_range": values[4],
                    "coef": np.array(values[5:14], dtype=float).reshape(3, 3),
                    "in_off": np.array(values[14:17], dtype=float),
                    "out_off": np.array(values[17:20], dtype=float),
                }
                pixels = []
            elif fields[0] == "p" and settings is not None:
                pixels.append([int(v) for v in fields[1:9]])
            else:
                sys.exit(f"FAIL: {path}:{number}: unexpected line")
    if settings is not None and pixels:
        yield settings, np.array(pixels, dtype=float)


def convert(settings, pixels):
    """Range mapping and the matrix in real arithmetic, with the same clamps."""
    x = pixels[:, 1:4].copy()

    def range_map(value, code):
        return np.clip((value - 2048) * (code + 9) / 8 + 2048, 0, 4095)

    if settings["range_en"] and settings["y_en"]:
        x[:, 1] = range_map(x[:, 1], settings["y_range"])
    if settings["range_en"] and settings["uv_en"]:
        x[:, 0] = range_map(x[:, 0], settings["uv_range"])
        x[:, 2] = range_map(x[:, 2], settings["uv_range"])
    y = (x + settings["in_off"]) @ (settings["coef"] / 4096).T + settings["out_off"]
    return np.clip(y, 0, 4095)


def main():
    dump = dump_path(__doc__, "pixels")

    worst, where, count = -1.0, "", 0
    worst_mapped, worst_plain = 0.0, 0.0
    for index, (settings, pixels) in enumerate(read_blocks(dump)):
        model = convert(settings, pixels)
        seen = pixels[:, 5:8]
        error = np.abs(seen - model)
        count += error.size

        # Alpha passes unchanged
        if np.any(pixels[:, 0] != pixels[:, 4]):
            print(f"FAIL: block {index}: alpha changed")
            return 1
        mapped = settings["range_en"] and (settings["y_en"] or settings["uv_en"])
        if mapped:
            worst_mapped = max(worst_mapped, float(error.max()))
        else:
            worst_plain = max(worst_plain, float(error.max()))
        if error.max() > worst:
            n, c = np.unravel_index(np.argmax(error), error.shape)
            worst = float(error.max())
            coef = " ".join(f"{v:.0f}" for v in settings["coef"].ravel())
            where = (f"block {index}, range mapping {'on' if mapped else 'off'} (Y {settings['y_en']}:{settings['y_range']}, "
                     f"UV {settings['uv_en']}:{settings['uv_range']}), matrix {coef}, "
                     f"input {pixels[n, 1:4].astype(int).tolist()}, output c{c} seen {seen[n, c]:.0f}, "
                     f"model {model[n, c]:.4f}")

    if count == 0:
        print("FAIL: the dump holds no pixel")
        return 1
    print(f"accuracy: {count} components, worst error {worst_plain:.4f} LSB without range mapping, "
          f"{worst_mapped:.4f} LSB with it")
    print(f"accuracy: worst {worst:.4f} LSB at {where}")
    return verdict(worst, "matrix")


if __name__ == "__main__":
    sys.exit(main())
