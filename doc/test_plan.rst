=========
Test plan
=========

The block is verified by unit testbenches for the hardest units and by the top-level C++ harness, which
checks every port against the transaction-level reference model. Both are written from the interface
specification. The project's test list names every test that runs today, and the design review table names
the tests that cover each review finding. This plan describes the top-level tests of the video layers and
of resets, and lists the cases that no test reaches yet.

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

Resets at the top level
=======================

Each of the three clock domains is reset alone while the rest of the design carries traffic. In the
full-traffic tests both ports show all four layers. Port 0 runs 320 x 16 with G0 (ARGB8888, per-pixel
alpha) under V0 (NV12 upscaled 1.7 times with chroma interpolation and the BT.709 matrix, cut by the
right edge), and port 1 runs 192 x 12 with G1 (ARGB1555) under V1 (YUY2 downscaled to three quarters).
Both monitors compute the CRC of a region, check it against the value that the model predicts for the
program, and detect frozen frames with ``FREEZE_FRAMES`` 2. Write-back captures a blender in every
frame at half size in NV12 through its scaler and matrix. Reads take 150 to 700 ns and writes 250 to
1,200 ns, and the memory drops ``ARREADY``, ``AWREADY`` and ``WREADY`` at random.

Each of the eight rounds of a test runs to a random line and pair of the port under test, waits until
reads and writes are in flight and a capture is being written (in some rounds until a W burst is half
transferred), and asserts the reset. The first round resets for a single cycle, and the later ones draw
their lengths from 2 to 16, 17 to 400 and 1 to 3 cycles in turn (17 to 600 port cycles for a port).

Every fourth round instead resets the core 1 to 700 cycles after output 0 commits its program again, so
that the reset meets the copies of its tables, or resets the port 0 to 12 pairs after pair 0 of its
commit line, while the commit-line event may still be crossing to the core (not with the own-capture
variants below). The specification does not
say whether such an event reaches the core, so the harness accepts either outcome. ``FRAME_COUNT`` may
then miss the event, and the layers may or may not fetch the frame it would have started.

The variants ``top_reset_core_full_slow_ports`` (port clocks of 13,468 and 6,734 ps, four rounds) and
``top_reset_port1_full_slow_port`` (port 1 at 13,468 ps, port 0 at 6,734 ps) repeat the tests with port
clocks two and four times slower than the target. Throughout every test, the harness checks that
``PREADY``, ``RREADY``, ``BREADY``, ``ARVALID``, ``AWVALID`` and ``WVALID`` are low while the core is in
reset and that ``BREADY`` is high outside it.

.. list-table::
   :header-rows: 1

   * - Test
     - Reset
     - Check
   * - ``top_reset_core_full``
     - Core, with write-back capturing blender 0
     - In the first cycle after the reset, an APB read or write starts its setup phase and completes
       without a wait state, and the memory offers a stray R beat (or ``ARREADY``), a B response with no
       write outstanding and ``AWREADY``, while the design drives ``BREADY`` high and no request. The
       capture in progress is abandoned and ``WB_STATUS`` reads 0. Every address of the global, output,
       layer and write-back banks reads the model's reset value, or the value written in the first
       cycle. Both ports keep their timing and show the underflow color, and nothing is requested, until
       software programs again. The first reads and writes of the new program follow the model's burst
       lists, and its frames, CRC results and three captures are bit-exact with no ``CRC_MISMATCH``.
   * - ``top_reset_port0_full``, ``top_reset_port1_full``
     - Port 0 or 1, with write-back capturing the other port's blender
     - The port drives 0 on every output from the first edge of its reset to its first edge after it,
       and an APB read and write start in the core's first cycle after it. The core resends the active
       settings within 48 port clocks plus 48 core clocks, and the port restarts at its commit line with
       bit-exact frames and CRC results and a new freeze run that raises ``FROZEN`` once. The other port
       shows every frame bit-exact without underflow and keeps its freeze run, and every capture of its
       blender is written bit-exact with none skipped. No CRC mismatch is raised in the whole test.
   * - ``top_reset_port0_full_own_capture``, ``top_reset_port1_full_own_capture``
     - Port 0 or 1, with write-back capturing the same port's blender, reset at least two lines before
       the end of its active area
     - As above for the ports. The capture in progress ends as the bursts written so far allow (cut
       by the restart's first frame start with ``WB_SKIP``, or done), which ``WB_STATUS`` is read to
       settle, and every later capture is bit-exact.

The shorter tests cover one aspect each: ``top_reset_core``, ``top_reset_port0`` and
``top_reset_port1`` reset one domain under two graphics layers, ``top_reset_core_short`` gives a
one-cycle core reset to a port clock 18 times slower, ``top_reset_core_commit`` resets the core while
new port settings are on their way, ``top_mon_reset_*`` follow the monitor's results and freeze runs
across each reset, and ``top_wb_reset`` resets the core inside a W burst.

Cases not reached yet
=====================

.. list-table::
   :header-rows: 1

   * - Case
     - Check
   * - An early read and a late start injected into the top-level harness
     - the harness's checks on a port's first frame fire
   * - Full-traffic resets with an interlaced output, and resets of two domains that overlap
     - as for the progressive outputs above
