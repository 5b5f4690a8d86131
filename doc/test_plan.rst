=========
Test plan
=========

The block is verified by unit testbenches for the hardest units and by the top-level C++ harness, which
checks every port against the transaction-level reference model. Both are written from the interface
specification. The project's test list names every test that runs today, and the design review table names
the tests that cover each review finding. This plan describes the top-level tests of the video layers and
of use case 2 (containment), and lists the cases that no test reaches yet.

Video layers at the top level
=============================

These tests run the video layers through ``mdp_top`` and check every frame of both ports against the
model. The random and error seeds (``top_random_*``, ``top_errors_*``) also place video layers of every
video format and a few RGB formats, scaled and unscaled, with both chroma modes, range mapping, layer
matrices and random coefficient tables, partly or wholly off screen, and the error seeds add rejected
video-layer programs and read errors on video planes.

.. list-table::
   :header-rows: 1

   * - Test
     - Case
     - Check
   * - ``top_uc1_video``
     - Use case 1: port 0 at 3840 wide with two full-width ARGB8888 layers and NV12 upscaled 2x on V0,
       port 1 at 1920 wide with YUY2 scaled from 1440 on V1, 9 GB/s, 300 to 1,500 ns, a 4 us stall every
       8 lines
     - zero underflow pixels, 10 frames of port 0 and both ports bit-exact
   * - ``top_dr7_downscale_half``
     - 3840-wide NV12 downscaled by 1/2 on a 4K60 line (DR-7)
     - zero underflow pixels, bit-exact
   * - ``top_dr18_quarter_budget``
     - 3840-wide NV12 downscaled by 1/4 at ``LINE_BUDGET`` 1,920, then 1,919 (DR-18)
     - the first runs without underflow, the second is rejected with rule 7 and the first stays shown
   * - ``top_dr8_nv12_odd``, ``top_dr8_nv21_odd``
     - Odd crop origins, widths and heights, both chroma modes, unscaled and scaled (DR-8)
     - bit-exact
   * - ``top_video_corner_edges``
     - A scaled layer ending at the right and bottom edges, then across each edge and corner
     - derived source rectangle and phases against the formulas, bit-exact
   * - ``top_video_corner_interlaced``
     - Scaled layers on an interlaced output whose two fields have an odd line total
     - bit-exact fields, field 1 half a step lower
   * - ``top_video_bus_errors``, ``top_video_bus_errors_unscaled``
     - Read errors on the luma and chroma planes, on random beats and on a burst's last beat
     - fill to the end of the frame, the other layers bit-exact, the next frame whole
   * - ``top_video_realloc``, ``top_video_realloc_unscaled``
     - Rings moved between planes at commits while the old holder has failing bursts in flight (DR-3)
     - the receiving layer bit-exact and without underflow from the first frame after the commit
   * - ``top_video_reject``
     - Twelve programs that break a video-layer checker rule, committed over running video layers
     - each rejected with the model's ``REJECT_CAUSE``, the shown frames unchanged
   * - ``uc3_ffmpeg``
     - NV12, NV21, UYVY, YUY2 and P010 surfaces converted with the BT.709 limited-range matrix
     - within 2 LSB at 8 bits of ffmpeg's conversion of the same surfaces

For ``uc3_ffmpeg`` you need the Debian package ffmpeg. Its scale filter is run with ``in_h_chr_pos=0``
and ``in_v_chr_pos=0`` (chroma on the even luma columns and rows) and ``flags=bilinear`` with
``full_chroma_int`` and ``full_chroma_inp``, which matches linear chroma interpolation. Because swscale
moves a filter that reaches past the bottom edge instead of repeating the last chroma row, the 4:2:0
surfaces are given to ffmpeg with their last rows repeated, and only the surface's own rows are compared.
The port's 10-bit values are rounded to 8 bits.

Use case 2 at the top level
===========================

The error seeds (``top_errors_a`` to ``top_errors_d``, seeds 201 to 400, 50 to a test) check containment
over the whole design. Each seed brings up a random program on both outputs with all four layers, whose
video layers are scaled or not and partly or wholly off screen, and then runs eight rounds. Throughout,
each read burst of any plane is answered with probability 0.1, and at most once per layer and frame, with
SLVERR or DECERR on a random beat, an early RLAST or a late RLAST. At a random point of the frame each round
does one of these:

- random shadow writes with no GO, then the good program written back;
- a program that breaks one checker rule, with its GO;
- a new program for both outputs, committed;
- a beat with a random stray ``RID``;
- nothing more.

The broken programs cover every checker rule: timing, commit line, format, scale ratio and window size,
pitch, alignment, fetch budget, line work, window, ownership, rings and thresholds.

Write-back runs in every seed, with decisions drawn from a second random stream seeded from the seed.
Before each round's action it takes one of these steps:

.. list-table::
   :header-rows: 1

   * - Step
     - What happens
   * - New capture
     - Captures are stopped, then a blender of either output or a single layer is captured in a random
       format (ARGB8888, RGB565, UYVY, YUY2, NV12, NV21 or P010), unscaled or scaled, with or without the
       matrix, at random ``IDLE_CYCLES``. A layer is first released by its output and committed to
       write-back. The first scaled capture writes a coefficient table.
   * - Rejected program
     - A write-back program that breaks rule 0 (source), 2 (format), 3 (step or size), 4 (pitch), 5
       (alignment) or 9 (a layer still owned by an output), with its GO
   * - Shadow writes
     - Random values written to write-back's bank with no GO, then the program again
   * - ``START``
     - One frame of the lent layer, and sometimes a second ``START`` while it runs, which cuts or skips
   * - None
     - Captures of a blender go on at every frame start

About a third of the new captures and ``START`` steps also answer a random write burst of a coming capture
with SLVERR or DECERR. After each step the test reads and clears ``WB_STATUS`` and the write-back bits of
``IRQ_STATUS``. Read errors also hit the layer that write-back captures.

.. list-table::
   :header-rows: 1

   * - Check
     - Applied to
   * - Pixel count and sync timing against the active bank
     - every frame of both ports
   * - Layers not hit are bit-exact, a hit layer shows its fill color from one pixel to the end of the
       frame, no later than its first lost pixel, and the next frame is whole
     - every frame of both ports
   * - Correct output from the first frame after a commit, and unchanged output after a rejection or a
       shadow write with no GO
     - every frame of both ports
   * - Every AR and AW inside its surface window and no burst across a 4 KB boundary
     - every burst
   * - Outcome of the capture (done, bus error or cut), ``WB_STATUS``, ``IRQ_STATUS``, ``REJECT_CAUSEWB``
     - every capture and every read
   * - Every byte of a capture that is done, and every byte of the bursts written by an abandoned one
     - every capture

A capture whose source is hit is compared with the model's capture in which each hit layer shows its fill
from one pixel on. That pixel depends on how far the layer had got when the error came, which the
specification does not fix, so the harness searches for it in the written bytes, within the bound of the
first pixel whose data was lost. Every other byte of the capture is then checked exactly.
``top_wb_harness_selftest`` shows that this search refuses a changed byte, a fill that starts after its
bound, and own pixels after the fill.

The seeds keep these limits, so that every frame stays predictable:

- A blender is captured only when its output's commit line lies below the active area, so that a
  capture's end and the next frame start never fall in the same cycles.
- Write-back's GO is written where its commit point cannot meet a frame start of a captured blender,
  and a commit that turns captures on ends its table copy before the next frame start.
- A second ``START`` comes at least 200 cycles after the first, once the first frame's fetch has begun.
- Blender captures are scaled down only, since a scaler that writes more pixels than the blender
  delivers may overflow, as the specification allows.
- While a blender frame is captured, read errors are planned on one of its layers only. A stray beat or an
  error near a frame start can still hit a second layer.

Run one seed with ``dv/tests/top/run.sh errors +seed=N``, and add ``+wb=0`` to run it without write-back.

Cases not reached yet
=====================

.. list-table::
   :header-rows: 1

   * - Case
     - Check
   * - An early read and a late start injected into the top-level harness
     - the harness's checks on a port's first frame fire
   * - A capture that overflows, an upscaled blender capture and a reset of any domain while write-back
       writes, mixed into the error seeds (``top_wb_overflow`` and ``top_wb_reset`` cover them alone)
     - the outcome and the display frames stay as predicted
