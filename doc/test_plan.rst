=========
Test plan
=========

The block is verified by unit testbenches for the hardest units and by the top-level C++ harness, which
checks every port against the transaction-level reference model. Both are written from the interface
specification. The project's test list names every test that runs today, and the design review table names
the tests that cover each review finding. This plan describes the top-level tests of the video layers, the
harness's rules for port starts and table contents, the probes that show the harness's own checks firing,
and the cases that no test reaches yet.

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

Port starts and table contents
==============================

A port that starts, from an idle port's commit or from the end of its reset, runs from its first commit-line
event, so the harness takes that event as the output's only commit point while the port starts. An APB
access completing between the event and the port's first visible sync is applied after it. A GO whose
verdict turns ready between the settings and the first commit line meets both kinds of commit point, and the
harness reports it as an unpredictable outcome, so a test must keep it out of that window. It does the same
for an idle owner whose verdict turns ready while the table copies of its last commit may still run, since a
copy can end anywhere up to 1,056 cycles after its commit. ``top_start_go_pending`` starts port 0 on a 1080p
line, whose first sync comes 1,004 pairs into the commit line. In the first round GO and two shadow writes
follow the commit that starts the port. In the second GO is written in the last cycles of a port reset, so
it is pending at the first commit line, and two shadow writes land after that line. Each time the test
checks where every access landed, that GO is still pending when the first sync shows, and every frame
against the model. The GO and the writes commit together at the next commit line.

Table entries are undefined from power-up until written. The model marks the entries written and
carries the marks into the active copies at each commit. A frame or write-back result that needs an
unwritten entry (a CLUT index in a layer's source rectangle, a scaler phase in use, a gamma entry) is
reported by the harness as an error of the test, so every test writes the tables it uses.

Harness checks shown by probes
==============================

A probe is a deliberate test bug: one line of a copy of the tree is replaced, in the RTL, the harness or
a test, and the named test must then fail with the message of the check the probe was written for. The
probes are listed in ``dv/mutants/probes.tsv`` in the format of the mutant table, with the check's message
in the kind column. They never change the shipped files. You run them with ``make probes``, which applies
each one to its own copy under ``build/mutants/`` and reports ``KILLED`` when the message appears,
``MISSED`` when the test fails without it, and ``NO-BUILD`` or ``TIME-OUT`` when the copy does not build
or the test runs past its wall-clock limit (neither counts as a kill).

.. list-table::
   :header-rows: 1

   * - Probe
     - Deliberate bug
     - Test
     - Check that must fire
   * - p01
     - An idle port starts its timing one line before ``COMMIT_LINE``
     - ``top_smoke``
     - the port left idle too early for a start at the commit line
   * - p02
     - The checker's verdict takes 1,024 cycles instead of 256, so an idle port gets its settings and
       starts long after the commit that the model predicts
     - ``top_smoke``
     - the first commit-line event came later than the settings transfer allows
   * - p03
     - The pixel buffer's staging margin cut from 3 to 1
     - ``memory_staging_margin``
     - ``RREADY`` high with 6 beats staged, against the margin of 3 that the memory testbench expects
   * - p04
     - ``o_urgent`` held high
     - ``top_smoke``
     - ``o_urgent`` high with no layer enabled
   * - p05
     - ``AWVALID`` held high out of reset
     - ``top_smoke``
     - the write channel active with write-back never enabled
   * - p06
     - A test writes only the first 128 CLUT entries of an INDEX8 layer
     - ``top_dr1_table_copy``
     - the test used an unwritten table entry
   * - p07
     - The harness commits a starting port's GO as soon as its verdict is ready, as if the port were idle
     - ``top_start_go_pending``
     - a write landed outside the window between the first commit line and the first sync

Every probe is reported by its check. A top-level probe takes 6 to 13 minutes, most of it the build of its
own top-level testbench, and the unit-level probe p03 takes 40 seconds. Only p03 runs in ``make test``.

Cases not reached yet
=====================

.. list-table::
   :header-rows: 1

   * - Case
     - Check
   * - A layer reading its first frame before the port's first commit-line event
     - the harness's early-read check fires (no probe reaches it, because the frame start waits for the
       commit's table copies, which end long after that event)
