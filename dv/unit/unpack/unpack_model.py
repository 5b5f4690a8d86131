#!/usr/bin/env python3
"""Unpacker reference model and test case writer.

The model follows the Murree-DPU interface specification, sections Pixel
formats, Byte ranges of a row, Chroma upsampling, Fetch and Rotation. It works
pixel by pixel on a surface held in memory and knows nothing of the RTL's
structure. A rotated frame reads a tiled surface: its expected pixels come
from the rotated image R, and its words from the strip walk and the passes.
"""

import argparse
import sys
from pathlib import Path

import numpy as np

WORD_BYTES = 32
COMP_BITS = 12
OPAQUE = (1 << COMP_BITS) - 1

FORMATS = {
    "ARGB8888": 0,
    "ABGR8888": 1,
    "RGBA8888": 2,
    "BGRA8888": 3,
    "RGB888": 4,
    "RGB565": 5,
    "ARGB1555": 6,
    "ARGB4444": 7,
    "ARGB2101010": 8,
    "INDEX8": 9,
    "UYVY": 10,
    "YUY2": 11,
    "NV12": 12,
    "NV21": 13,
    "P010": 14,
}
GRAPHICS = [name for name, code in FORMATS.items() if code <= FORMATS["INDEX8"]]
VIDEO = [name for name in FORMATS if name != "INDEX8"]
PACKED_422 = ("UYVY", "YUY2")
PLANAR = ("NV12", "NV21", "P010")
ROTATABLE = [name for name in FORMATS if name not in ("RGB888",) + PACKED_422]
ROTATION_CODES = {0: 0, 90: 1, 270: 3}
TILE_BYTES = 128
TILE_COLUMN_BYTES = 64

# Packed RGB layouts: bytes per pixel and (msb, lsb) of each component
RGB_LAYOUT = {
    "ARGB8888": (4, {"a": (31, 24), "r": (23, 16), "g": (15, 8), "b": (7, 0)}),
    "ABGR8888": (4, {"a": (31, 24), "b": (23, 16), "g": (15, 8), "r": (7, 0)}),
    "RGBA8888": (4, {"r": (31, 24), "g": (23, 16), "b": (15, 8), "a": (7, 0)}),
    "BGRA8888": (4, {"b": (31, 24), "g": (23, 16), "r": (15, 8), "a": (7, 0)}),
    "RGB888": (3, {"r": (23, 16), "g": (15, 8), "b": (7, 0)}),
    "RGB565": (2, {"r": (15, 11), "g": (10, 5), "b": (4, 0)}),
    "ARGB1555": (2, {"a": (15, 15), "r": (14, 10), "g": (9, 5), "b": (4, 0)}),
    "ARGB4444": (2, {"a": (15, 12), "r": (11, 8), "g": (7, 4), "b": (3, 0)}),
    "ARGB2101010": (4, {"a": (31, 30), "r": (29, 20), "g": (19, 10), "b": (9, 0)}),
}


def expand(value, bits):
    """Replicate the top bits of an n-bit value up to 12 bits."""
    value = np.asarray(value, dtype=np.int64)
    out = np.zeros_like(value)
    filled = 0
    while filled < COMP_BITS:
        take = min(bits, COMP_BITS - filled)
        out = (out << take) | (value >> (bits - take))
        filled += take
    return out


def field(value, msb, lsb):
    return (value >> lsb) & ((1 << (msb - lsb + 1)) - 1)


def little_endian(row, offset, count):
    """Integers of count bytes starting at each byte offset of a row."""
    offset = np.asarray(offset, dtype=np.int64)
    value = np.zeros_like(offset)
    for k in range(count):
        value |= row[offset + k].astype(np.int64) << (8 * k)
    return value


class Frame:
    """One frame of a test: settings, surface, word streams, expected beats."""

    # Visibility codes of the frame list
    SHOWN = 1
    NOT_VISIBLE = 0
    NO_OWNER = 2

    def __init__(self, fmt, crop, src, field_fetch=0, parity=0, interp=0,
                 premult=0, show=SHOWN, clut=None):
        self.fmt = fmt
        self.crop_x, self.crop_y, self.crop_w, self.crop_h = crop
        self.src_x, self.src_y, self.src_w, self.src_h = src
        self.field_fetch = field_fetch
        self.parity = parity
        self.interp = interp
        self.premult = premult
        self.show = show
        self.shown = show == Frame.SHOWN
        self.clut = clut
        self.in_pct = 100
        self.ready_pct = 100
        self.abort_kind = 0
        self.abort_after = -1
        self.perf = 0
        self.clut_mid = 0
        self.clut_writes = []
        self.words = [[], []]
        self.beats = []
        self.rotation = 0
        self.heads = (0, 0)

    # Crop of the surface and crop of the image the unpacker sees
    def surface_crop(self):
        return self.crop_x, self.crop_y, self.crop_w, self.crop_h

    def image_crop(self):
        return self.crop_x, self.crop_y, self.crop_w, self.crop_h

    # Rows of the source rectangle in the surface
    def source_rows(self):
        if self.field_fetch:
            return [self.src_y + 2 * r + self.parity for r in range(self.src_h)]
        return [self.src_y + r for r in range(self.src_h)]

    def sample_size(self):
        return 2 if self.fmt == "P010" else 1

    def chroma_samples(self):
        smax = (self.crop_x + self.crop_w - 1) // 2
        cs0 = self.src_x // 2
        cs1 = min((self.src_x + self.src_w) // 2, smax)
        return cs0, cs1, smax

    def chroma_rows(self):
        assert not self.field_fetch, "the checker never pairs FIELD_FETCH with a two-plane format"
        rmax = (self.crop_y + self.crop_h - 1) // 2
        return self.src_y // 2, min((self.src_y + self.src_h) // 2, rmax), rmax

    def plane0_range(self):
        """Start byte and length of the needed bytes of a plane-0 row."""
        if self.fmt in PACKED_422:
            cs0, cs1, _ = self.chroma_samples()
            return 4 * cs0, 4 * (cs1 - cs0 + 1)
        if self.fmt in PLANAR:
            s = self.sample_size()
            return self.src_x * s, self.src_w * s
        bpp = 1 if self.fmt == "INDEX8" else RGB_LAYOUT[self.fmt][0]
        return self.src_x * bpp, self.src_w * bpp

    def plane1_range(self):
        cs0, cs1, _ = self.chroma_samples()
        s = self.sample_size()
        return 2 * s * cs0, 2 * s * (cs1 - cs0 + 1)

    def plane0_row_bytes(self):
        """Bytes from a row start to the end of the crop."""
        x_end = self.crop_x + self.crop_w
        if self.fmt in PACKED_422:
            return 4 * ((x_end - 1) // 2 + 1)
        if self.fmt in PLANAR:
            return x_end * self.sample_size()
        bpp = 1 if self.fmt == "INDEX8" else RGB_LAYOUT[self.fmt][0]
        return x_end * bpp

    # Surfaces
    def make_surfaces(self, rng):
        def pitch_for(need):
            return (need + WORD_BYTES - 1) // WORD_BYTES * WORD_BYTES + WORD_BYTES * int(rng.integers(0, 2))

        rows0 = max(self.source_rows()) + 1
        self.plane0 = rng.integers(0, 256, size=(rows0, pitch_for(self.plane0_row_bytes())), dtype=np.uint8)
        self.plane1 = None
        if self.fmt in PLANAR:
            _, cr1, rmax = self.chroma_rows()
            _, _, smax = self.chroma_samples()
            rows1 = max(cr1, rmax) + 1
            need1 = 2 * self.sample_size() * (smax + 1)
            self.plane1 = rng.integers(0, 256, size=(rows1, pitch_for(need1)), dtype=np.uint8)

    # Fetch: every 32-byte beat that holds a needed byte, row by row
    def make_words(self):
        def row_words(surface, row, start, length):
            first = start // WORD_BYTES
            last = (start + length - 1) // WORD_BYTES
            out = []
            for beat in range(first, last + 1):
                chunk = surface[row, beat * WORD_BYTES:(beat + 1) * WORD_BYTES]
                out.append(int.from_bytes(chunk.tobytes(), "little"))
            return out

        self.words = [[], []]
        if not self.shown:
            return
        start, length = self.plane0_range()
        for row in self.source_rows():
            self.words[0] += row_words(self.plane0, row, start, length)
        if self.fmt in PLANAR:
            cr0, cr1, _ = self.chroma_rows()
            start, length = self.plane1_range()
            for row in range(cr0, cr1 + 1):
                self.words[1] += row_words(self.plane1, row, start, length)

    # Pixels of one surface row at columns xs: arrays of a, c0, c1, c2
    def decode_row(self, y, xs):
        row = self.plane0[y]
        if self.fmt == "INDEX8":
            entry = np.array([self.clut[i] for i in row[xs]], dtype=np.int64)
            a = np.full(len(xs), OPAQUE)
            return a, expand(entry >> 16 & 255, 8), expand(entry >> 8 & 255, 8), expand(entry & 255, 8)
        if self.fmt in RGB_LAYOUT:
            bpp, comps = RGB_LAYOUT[self.fmt]
            value = little_endian(row, xs * bpp, bpp)
            out = {}
            for name in "argb":
                if name in comps:
                    msb, lsb = comps[name]
                    out[name] = expand(field(value, msb, lsb), msb - lsb + 1)
                else:
                    out[name] = np.full(len(xs), OPAQUE)
            return out["a"], out["r"], out["g"], out["b"]
        return self.decode_yuv(y, xs)

    def decode_yuv(self, y, xs):
        _, _, smax = self.chroma_samples()
        if self.fmt in PACKED_422:
            row = self.plane0[y]
            y_byte, cb_byte, cr_byte = {"UYVY": ((1, 3), 0, 2), "YUY2": ((0, 2), 1, 3)}[self.fmt]
            luma = expand(row[4 * (xs // 2) + np.where(xs % 2 == 0, y_byte[0], y_byte[1])], 8)

            def sample(s):
                return expand(row[4 * s + cb_byte], 8), expand(row[4 * s + cr_byte], 8)

            vertical = sample
        else:
            s = self.sample_size()
            if s == 2:
                luma = expand(little_endian(self.plane0[y], 2 * xs, 2) >> 6, 10)
            else:
                luma = expand(self.plane0[y, xs], 8)
            _, _, rmax = self.chroma_rows()

            def plane_sample(r, samples):
                row = self.plane1[r]
                if s == 2:
                    first = expand(little_endian(row, 4 * samples, 2) >> 6, 10)
                    second = expand(little_endian(row, 4 * samples + 2, 2) >> 6, 10)
                else:
                    first = expand(row[2 * samples], 8)
                    second = expand(row[2 * samples + 1], 8)
                return (second, first) if self.fmt == "NV21" else (first, second)

            def vertical(samples):
                if self.interp == 0 or y % 2 == 0:
                    return plane_sample(y // 2, samples)
                upper = plane_sample((y - 1) // 2, samples)
                lower = plane_sample(min((y + 1) // 2, rmax), samples)
                return tuple((u + l + 1) >> 1 for u, l in zip(upper, lower))

        even = xs // 2
        cb, cr = vertical(even)
        if self.interp == 1:
            nxt_cb, nxt_cr = vertical(np.minimum((xs + 1) // 2, smax))
            odd = xs % 2 == 1
            cb = np.where(odd, (cb + nxt_cb + 1) >> 1, cb)
            cr = np.where(odd, (cr + nxt_cr + 1) >> 1, cr)
        return np.full(len(xs), OPAQUE), cr, luma, cb

    # Beats of the source rectangle in raster order
    def make_beats(self, ppc):
        self.beats = []
        if not self.shown:
            return
        xs = np.arange(self.src_x, self.src_x + self.src_w, dtype=np.int64)
        rows = self.source_rows()
        for r, y in enumerate(rows):
            a, c0, c1, c2 = self.decode_row(y, xs)
            count = (self.src_w + ppc - 1) // ppc
            for b in range(count):
                pix = []
                pv = 0
                for i in range(ppc):
                    x = b * ppc + i
                    if x < self.src_w:
                        pix.append((int(a[x]), int(c0[x]), int(c1[x]), int(c2[x])))
                        pv |= 1 << i
                    else:
                        pix.append((0, 0, 0, 0))
                self.beats.append({
                    "pix": pix,
                    "pv": pv,
                    "sol": int(b == 0),
                    "eol": int(b == count - 1),
                    "eof": int(b == count - 1 and r == len(rows) - 1),
                })

    def pack_beat(self, beat, ppc):
        """Bit pattern of beat_t (two pixels) or vbeat_t (eight pixels)."""
        value = 0
        for a, c0, c1, c2 in reversed(beat["pix"]):
            value = (value << 48) | (a << 36) | (c0 << 24) | (c1 << 12) | c2
        value = (value << ppc) | beat["pv"]
        if ppc == 2:
            value = (value << 1) | self.premult
        for flag in ("sol", "eol", "eof"):
            value = (value << 1) | beat[flag]
        return value


# ---------------------------------------------------------------------------
# Test cases


def geometry(rng, width, odd_x, margin, rows=2, odd_y=None):
    """Crop and source rectangle for a source width and origin parity.

    margin selects how the source sits in the crop: 0 flush with both
    edges, 1 with columns left over on the right (so the chroma sample after
    the last pixel lies in the crop), 2 with columns left on both sides.
    """
    left = 0 if margin == 0 else int(rng.integers(1, 6))
    right = 0 if margin == 0 else int(rng.integers(1, 6))
    if margin == 1:
        left = 0
    src_x = int(rng.integers(0, 40)) * 2 + int(odd_x) + left
    crop_x = src_x - left
    crop_w = width + left + right
    if odd_y is None:
        odd_y = int(rng.integers(0, 2))
    top = int(rng.integers(0, 3))
    bottom = int(rng.integers(0, 3))
    src_y = int(rng.integers(0, 10)) * 2 + int(odd_y) + top
    crop_y = src_y - top
    crop_h = top + rows + bottom
    return (crop_x, crop_y, crop_w, crop_h), (src_x, src_y, width, rows)


def field_geometry(rng, width, rows):
    """Crop and source rectangle of a field-fetched layer.

    The window's first row i0 gives src_y = CROP_Y + 2 i0, and the crop
    spans 2 CROP_H surface rows.
    """
    first = int(rng.integers(0, 3))
    crop_x = int(rng.integers(0, 40))
    crop_y = int(rng.integers(0, 10))
    crop_h = first + rows + int(rng.integers(0, 3))
    src_x = crop_x + int(rng.integers(0, 3))
    return (crop_x, crop_y, src_x - crop_x + width + 1, crop_h), (src_x, crop_y + 2 * first, width, rows)


def random_clut(rng):
    return [int(v) for v in rng.integers(0, 1 << 24, size=256)]


def build_case(ppc, fmt, seed):
    rng = np.random.default_rng(seed)
    clut = random_clut(rng) if fmt == "INDEX8" else None
    frames = []

    def add(frame, **options):
        frame.clut = clut
        if not frame.field_fetch:
            frame.parity = int(rng.integers(0, 2))
        for key, value in options.items():
            setattr(frame, key, value)
        frames.append(frame)
        return frame

    modes = [0, 1] if fmt in PACKED_422 + PLANAR else [0]

    # Directed widths at even and odd origins, flush and inside the crop
    for width in (1, 2, 3, 7, 33):
        for odd_x in (0, 1):
            for interp in modes:
                margin = int(rng.integers(0, 3))
                rows = int(rng.integers(1, 5))
                crop, src = geometry(rng, width, odd_x, margin, rows)
                add(Frame(fmt, crop, src, interp=interp, premult=int(rng.integers(0, 2))),
                    in_pct=int(rng.integers(30, 101)), ready_pct=int(rng.integers(30, 101)))

    # Odd crop origins in x and y with odd widths, every margin
    if fmt in PACKED_422 + PLANAR:
        for interp in (0, 1):
            for margin in (0, 1, 2):
                for width in (5, 9, 17):
                    crop, src = geometry(rng, width, 1, margin, rows=5, odd_y=1)
                    add(Frame(fmt, crop, src, interp=interp), in_pct=70, ready_pct=70)

    # Full-width rows
    for odd_x in (0, 1):
        crop = (odd_x, 1, 3840, 3)
        src = (odd_x, 1, 3840, 3)
        add(Frame(fmt, crop, src, interp=modes[-1]), in_pct=90, ready_pct=90)

    # Full rate with no gaps and no backpressure
    for width in (1, 7, 33, 200, 3840):
        crop, src = geometry(rng, width, int(rng.integers(0, 2)), int(rng.integers(0, 3)), rows=4)
        add(Frame(fmt, crop, src, interp=modes[-1]), perf=1)

    # Random geometry, gaps and backpressure
    for _ in range(12):
        width = int(rng.integers(1, 300))
        crop, src = geometry(rng, width, int(rng.integers(0, 2)), int(rng.integers(0, 3)),
                             rows=int(rng.integers(1, 9)))
        add(Frame(fmt, crop, src, interp=int(rng.choice(modes)), premult=int(rng.integers(0, 2))),
            in_pct=int(rng.integers(10, 101)), ready_pct=int(rng.integers(10, 101)))

    # Rows of one field, picked by the fetch
    if fmt not in PLANAR:
        for parity in (0, 1):
            for interp in modes:
                crop, src = field_geometry(rng, int(rng.integers(1, 60)), rows=4)
                add(Frame(fmt, crop, src, field_fetch=1, parity=parity, interp=interp),
                    in_pct=80, ready_pct=80)

    # A hidden layer emits nothing and takes no word
    for show in (Frame.NOT_VISIBLE, Frame.NO_OWNER):
        crop, src = geometry(rng, 20, 0, 0)
        add(Frame(fmt, crop, src, show=show))

    # Restarts: by a start in mid-frame, by a start during setup, by a reset
    for kind, after in ((1, None), (1, 0), (2, None)):
        width = int(rng.integers(40, 200))
        crop, src = geometry(rng, width, 1, 2, rows=6)
        frame = add(Frame(fmt, crop, src, interp=modes[-1]), in_pct=70, ready_pct=60)
        count = 6 * ((width + ppc - 1) // ppc)
        frame.abort_kind = kind
        frame.abort_after = int(rng.integers(1, count)) if after is None else after
        crop, src = geometry(rng, 33, 1, 1, rows=3)
        add(Frame(fmt, crop, src, interp=modes[0]), in_pct=70, ready_pct=70)

    # Table rewrites between frames and identical writes during frames
    if fmt == "INDEX8":
        for step in range(3):
            clut = random_clut(rng)
            crop, src = geometry(rng, int(rng.integers(20, 120)), step % 2, 2, rows=3)
            frame = add(Frame(fmt, crop, src), in_pct=80, ready_pct=80, clut_mid=1)
            frame.clut_writes = list(enumerate(clut))
        frames[0].clut_writes = list(enumerate(frames[0].clut))

    for frame in frames:
        frame.make_surfaces(rng)
        frame.make_words()
        frame.make_beats(ppc)
    return frames


# ---------------------------------------------------------------------------
# Rotated layers


def element_shape(fmt, plane):
    """Element bytes e and tile rows T of a plane of a tiled surface."""
    if plane == 1:
        e = 4 if fmt == "P010" else 2
    elif fmt in ("INDEX8", "NV12", "NV21"):
        e = 1
    elif fmt in ("RGB565", "ARGB1555", "ARGB4444", "P010"):
        e = 2
    else:
        e = 4
    return e, TILE_COLUMN_BYTES // e


class RotatedFrame(Frame):
    """A frame of a layer rotated by 90 or 270 degrees.

    crop is the surface's crop. place gives the source rectangle inside the
    rotated image's crop as (left, top, width, rows): src_x = VCROP_X + left,
    and src_y = VCROP_Y + top, or VCROP_Y + 2 top with FIELD_FETCH.
    """

    def __init__(self, fmt, rotation, crop, place, **options):
        assert fmt in ROTATABLE and rotation in (90, 270)
        self.scrop = crop
        crop_x, crop_y, crop_w, crop_h = crop
        field_fetch = options.get("field_fetch", 0)
        n_c = 2 * crop_w if field_fetch else crop_w

        # Constants and crop of R
        self.y_b = crop_y + crop_h - 1
        self.x_r = crop_x + n_c - 1
        self.c90 = self.y_b | 1
        self.c270 = self.x_r | 1
        if rotation == 90:
            vcrop_x, vcrop_y = self.c90 - self.y_b, crop_x % 2
        else:
            vcrop_x, vcrop_y = crop_y % 2, self.c270 - self.x_r
        vcrop = (vcrop_x, vcrop_y, crop_h, crop_w)
        left, top, width, rows = place
        src_y = vcrop_y + (2 * top if field_fetch else top)
        super().__init__(fmt, vcrop, (vcrop_x + left, src_y, width, rows), **options)
        self.rotation = rotation
        self.heads = (0, 0)

    def surface_crop(self):
        return self.scrop

    # Surface pixel (x, y) that gives pixel (X, Y) of R
    def surface_pixel(self, big_x, big_y):
        crop_x, crop_y, _, _ = self.scrop
        if self.rotation == 90:
            return big_y + crop_x - self.crop_y, self.c90 - big_x
        return self.c270 - big_y, big_x + crop_y - self.crop_x

    # Surface chroma element (column, row) of chroma sample s of chroma row q of R
    def surface_chroma(self, s, q):
        crop_x, crop_y, _, _ = self.scrop
        if self.rotation == 90:
            return crop_x // 2 + q, (self.c90 - 1) // 2 - s
        return (self.c270 - 1) // 2 - q, crop_y // 2 + s

    # Strip walk constants: line l is plane column column(l), sample k is plane row row(k)
    def walk_map(self, plane):
        crop_x, crop_y, _, _ = self.scrop
        if plane == 0:
            f, g, h, e = crop_x - self.crop_y, self.c270, self.c90, crop_y - self.crop_x
        else:
            f, g, h, e = crop_x // 2, (self.c270 - 1) // 2, (self.c90 - 1) // 2, crop_y // 2
        if self.rotation == 90:
            return (lambda line: line + f), (lambda k: h - k)
        return (lambda line: g - line), (lambda k: k + e)

    # Byte of element (x, y) of plane p in the tiled memory
    def element_address(self, plane, x, y):
        e, t = element_shape(self.fmt, plane)
        return y // t * self.pitch[plane] + x // 2 * TILE_BYTES + x % 2 * TILE_COLUMN_BYTES + y % t * e

    def element(self, plane, x, y):
        e, _ = element_shape(self.fmt, plane)
        start = self.element_address(plane, x, y)
        return self.memory[plane][start:start + e]

    # Lines and sample positions of each used plane
    def plane_ranges(self, plane):
        if plane == 0:
            count = 2 * self.src_h if self.field_fetch else self.src_h
            return self.src_y, self.src_y + count - 1, self.src_x, self.src_x + self.src_w - 1
        cr0, cr1, _ = self.chroma_rows()
        cs0, cs1, _ = self.chroma_samples()
        return cr0, cr1, cs0, cs1

    def planes(self):
        return (0, 1) if self.fmt in PLANAR else (0,)

    def walk(self, plane):
        """Strip walk values of a plane as the checker derives them."""
        e, t = element_shape(self.fmt, plane)
        l0, l1, k0, k1 = self.plane_ranges(plane)
        column, row = self.walk_map(plane)
        y0, y1 = row(k0), row(k1)
        if self.rotation == 90:
            line_first = column(l0) % 2
            head, tail = (t - 1 - y0 % t) * e, (y1 % t) * e
        else:
            line_first = 1 - column(l0) % 2
            head, tail = (y0 % t) * e, (t - 1 - y1 % t) * e
        return {
            "strip_first": column(l0) // 2,
            "strips": abs(column(l1) // 2 - column(l0) // 2) + 1,
            "tile_first": y0 // t,
            "tiles": abs(y1 // t - y0 // t) + 1,
            "line_first": line_first,
            "lines": l1 - l0 + 1,
            "head": head,
            "tail": tail,
        }

    # Tiled surfaces, and R with its chroma as linear images for the decoder
    def make_surfaces(self, rng):
        crop_x, crop_y, crop_w, _ = self.scrop
        n_c = 2 * crop_w if self.field_fetch else crop_w
        self.pitch = {}
        self.memory = {}
        for plane in self.planes():
            _, t = element_shape(self.fmt, plane)
            x_max = crop_x + n_c - 1 if plane == 0 else (crop_x + n_c - 1) // 2
            y_max = self.y_b if plane == 0 else self.y_b // 2
            self.pitch[plane] = TILE_BYTES * (x_max // 2 + 1 + int(rng.integers(0, 2)))
            rows_of_tiles = y_max // t + 1
            self.memory[plane] = rng.integers(0, 256, size=rows_of_tiles * self.pitch[plane], dtype=np.uint8)

        e0, _ = element_shape(self.fmt, 0)
        lines = self.crop_y + (2 if self.field_fetch else 1) * self.crop_h
        samples = self.crop_x + self.crop_w
        self.plane0 = np.zeros((lines, samples * e0), dtype=np.uint8)
        for big_y in range(self.crop_y, lines):
            for big_x in range(self.crop_x, samples):
                x, y = self.surface_pixel(big_x, big_y)
                self.plane0[big_y, big_x * e0:(big_x + 1) * e0] = self.element(0, x, y)
        self.plane1 = None
        if self.fmt in PLANAR:
            e1, _ = element_shape(self.fmt, 1)
            _, _, rmax = self.chroma_rows()
            _, _, smax = self.chroma_samples()
            self.plane1 = np.zeros((rmax + 1, (smax + 1) * e1), dtype=np.uint8)
            for q in range(self.crop_y // 2, rmax + 1):
                for s in range(self.crop_x // 2, smax + 1):
                    x, y = self.surface_chroma(s, q)
                    self.plane1[q, s * e1:(s + 1) * e1] = self.element(1, x, y)

    # Passes: each needed line in line order, from the tiles of its strip
    def make_words(self):
        self.words = [[], []]
        walks = {plane: self.walk(plane) for plane in self.planes()}
        self.heads = tuple(walks[plane]["head"] if plane in walks else 0 for plane in (0, 1))
        if not self.shown:
            return
        for plane, walk in walks.items():
            e, t = element_shape(self.fmt, plane)
            l0, l1, _, _ = self.plane_ranges(plane)
            column, _ = self.walk_map(plane)
            step = -1 if self.rotation == 90 else 1
            tile_rows = [walk["tile_first"] + step * i for i in range(walk["tiles"])]
            for line in range(l0, l1 + 1):
                if self.field_fetch and (line - l0) % 2 != self.parity:
                    continue
                x = column(line)
                data = bytearray()
                for ty in tile_rows:
                    start = ty * self.pitch[plane] + x // 2 * TILE_BYTES + x % 2 * TILE_COLUMN_BYTES
                    chunk = self.memory[plane][start:start + TILE_COLUMN_BYTES].tobytes()
                    if self.rotation == 90:
                        chunk = b"".join(chunk[i * e:(i + 1) * e] for i in reversed(range(t)))
                    data += chunk
                first = walk["head"] // WORD_BYTES
                last = (len(data) - walk["tail"] - 1) // WORD_BYTES
                for word in range(first, last + 1):
                    chunk = bytes(data[word * WORD_BYTES:(word + 1) * WORD_BYTES])
                    self.words[plane].append(int.from_bytes(chunk, "little"))


def rotated_crop(rng, width, lines, odd_x, odd_y, big=False):
    """Surface crop of a rotated layer: width is CROP_H (R's width), lines CROP_W."""
    span = 400 if big else 140
    crop_x = int(rng.integers(0, span // 2)) * 2 + int(odd_x)
    crop_y = int(rng.integers(0, span // 2)) * 2 + int(odd_y)
    return crop_x, crop_y, lines, width


def rotated_place(rng, width, lines, trim):
    """Source rectangle inside R's crop: flush, or trimmed on every side."""
    if not trim:
        return 0, 0, width, lines
    left = int(rng.integers(0, min(width, 4)))
    top = int(rng.integers(0, min(lines, 3)))
    return left, top, int(rng.integers(1, width - left + 1)), int(rng.integers(1, lines - top + 1))


def build_rotated_case(ppc, fmt, seed):
    rng = np.random.default_rng(seed)
    clut = random_clut(rng) if fmt == "INDEX8" else None
    frames = []
    modes = [0, 1] if fmt in PLANAR else [0]

    def add(frame, **options):
        frame.clut = clut
        if not frame.field_fetch:
            frame.parity = int(rng.integers(0, 2))
        for key, value in options.items():
            setattr(frame, key, value)
        frames.append(frame)
        return frame

    def rotated(rotation, crop, place, **options):
        frame_options = {k: options.pop(k) for k in ("field_fetch", "parity", "interp", "premult", "show")
                         if k in options}
        return add(RotatedFrame(fmt, rotation, crop, place, **frame_options), **options)

    for rotation in (90, 270):
        # Directed sizes at every origin parity, flush and trimmed
        for width in (1, 2, 3, 7, 33):
            for lines in (1, 2, 5):
                for interp in modes:
                    odd_x, odd_y = int(rng.integers(0, 2)), int(rng.integers(0, 2))
                    crop = rotated_crop(rng, width, lines, odd_x, odd_y)
                    place = rotated_place(rng, width, lines, bool(rng.integers(0, 2)))
                    rotated(rotation, crop, place, interp=interp, premult=int(rng.integers(0, 2)),
                            in_pct=int(rng.integers(30, 101)), ready_pct=int(rng.integers(30, 101)))

        # Odd crop origins with odd sizes in both chroma modes
        for interp in (0, 1):
            for width, lines in ((5, 3), (9, 7), (17, 5), (65, 3)):
                crop = rotated_crop(rng, width, lines, 1, 1)
                rotated(rotation, crop, rotated_place(rng, width, lines, interp == 1), interp=interp,
                        in_pct=70, ready_pct=70)

        # First and last tile trims: the crop starts and ends at every place in a tile
        _, t = element_shape(fmt, 0)
        for first in (0, 1, t // 2 - 1, t // 2, t - 2, t - 1):
            for extent in (1, t - first, t - first + 1, 2 * t + 3):
                crop = (int(rng.integers(0, 40)), t * int(rng.integers(0, 3)) + first, int(rng.integers(1, 4)),
                        extent)
                rotated(rotation, crop, rotated_place(rng, extent, crop[2], False), interp=modes[-1],
                        in_pct=80, ready_pct=80)

        # Full rate with no gaps and no backpressure
        for width in (7, 200, 3840):
            crop = rotated_crop(rng, width, 3, int(rng.integers(0, 2)), int(rng.integers(0, 2)), big=True)
            rotated(rotation, crop, (0, 0, width, 3), interp=modes[-1], perf=1)

        # Random geometry, gaps and backpressure
        for _ in range(10):
            width, lines = int(rng.integers(1, 300)), int(rng.integers(1, 9))
            crop = rotated_crop(rng, width, lines, int(rng.integers(0, 2)), int(rng.integers(0, 2)), big=True)
            rotated(rotation, crop, rotated_place(rng, width, lines, True), interp=int(rng.choice(modes)),
                    premult=int(rng.integers(0, 2)), in_pct=int(rng.integers(10, 101)),
                    ready_pct=int(rng.integers(10, 101)))

        # Lines of one field
        if fmt not in PLANAR:
            for parity in (0, 1):
                width, lines = int(rng.integers(1, 60)), 4
                crop = rotated_crop(rng, width, lines + 1, int(rng.integers(0, 2)), int(rng.integers(0, 2)))
                place = (0, int(rng.integers(0, 2)), width, lines)
                rotated(rotation, crop, place, field_fetch=1, parity=parity, in_pct=80, ready_pct=80)

        # A linear frame between rotated ones, and a rotated frame cut short
        crop, src = geometry(rng, 33, 1, 2, rows=3)
        add(Frame(fmt, crop, src, interp=modes[-1]), in_pct=70, ready_pct=70)
        crop = rotated_crop(rng, 90, 6, 1, 1)
        frame = rotated(rotation, crop, (1, 1, 80, 5), interp=modes[-1], in_pct=70, ready_pct=60)
        frame.abort_kind = 1
        frame.abort_after = int(rng.integers(1, 5 * ((80 + ppc - 1) // ppc)))
        crop = rotated_crop(rng, 33, 3, 0, 1)
        rotated(rotation, crop, (0, 0, 33, 3), interp=modes[0], in_pct=70, ready_pct=70)

        # A hidden rotated layer emits nothing and takes no word
        crop = rotated_crop(rng, 20, 2, 1, 0)
        rotated(rotation, crop, (0, 0, 20, 2), show=Frame.NOT_VISIBLE)

    if fmt == "INDEX8":
        frames[0].clut_writes = list(enumerate(clut))

    for frame in frames:
        frame.make_surfaces(rng)
        frame.make_words()
        frame.make_beats(ppc)
    return frames


def write_case(frames, ppc, seed, out):
    out.mkdir(parents=True, exist_ok=True)
    lines = [f"{len(frames)} {seed}"]
    for k, frame in enumerate(frames):
        lines.append(" ".join(str(v) for v in (
            FORMATS[frame.fmt], frame.premult, frame.interp, frame.field_fetch, frame.parity,
            frame.show, *frame.surface_crop(),
            frame.src_x, frame.src_y, frame.src_w, frame.src_h, frame.in_pct, frame.ready_pct,
            frame.abort_kind, frame.abort_after, frame.perf, frame.clut_mid,
            len(frame.clut_writes), len(frame.words[0]), len(frame.words[1]), len(frame.beats),
            ROTATION_CODES[frame.rotation], *frame.image_crop(), *frame.heads)))
        for plane in (0, 1):
            (out / f"f{k}_w{plane}.hex").write_text("".join(f"{w:064x}\n" for w in frame.words[plane]))
        width = (4 * 12 * ppc + ppc + (4 if ppc == 2 else 3) + 3) // 4
        (out / f"f{k}_exp.hex").write_text(
            "".join(f"{frame.pack_beat(b, ppc):0{width}x}\n" for b in frame.beats))
        (out / f"f{k}_clut.hex").write_text("".join(f"{a:02x}{d:06x}\n" for a, d in frame.clut_writes))
        table = frame.clut if frame.clut is not None else [0] * 256
        (out / f"f{k}_table.hex").write_text("".join(f"{d:06x}\n" for d in table))
    (out / "frames.txt").write_text("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--ppc", type=int, choices=(2, 8), required=True)
    parser.add_argument("--fmt", choices=sorted(FORMATS), required=True)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--out", type=Path, required=True)
    parser.add_argument("--rotated", action="store_true", help="rotated layers on tiled surfaces")
    args = parser.parse_args()
    allowed = GRAPHICS if args.ppc == 2 else VIDEO
    if args.fmt not in allowed:
        sys.exit(f"{args.fmt} is not a format of OUT_PPC {args.ppc}")
    if args.rotated and args.fmt not in ROTATABLE:
        sys.exit(f"{args.fmt} cannot be rotated")
    if args.rotated:
        frames = build_rotated_case(args.ppc, args.fmt, args.seed)
    else:
        frames = build_case(args.ppc, args.fmt, args.seed)
    write_case(frames, args.ppc, args.seed, args.out)
    beats = sum(len(f.beats) for f in frames)
    words = sum(len(f.words[0]) + len(f.words[1]) for f in frames)
    kind = "rotated " if args.rotated else ""
    print(f"model: {kind}{args.fmt} at {args.ppc} pixels a beat, {len(frames)} frames, {words} words, {beats} beats")


if __name__ == "__main__":
    main()
